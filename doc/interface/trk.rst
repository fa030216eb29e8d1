Allocation tracker
==================

The allocation tracker (``bnv_alloc_tracker``, ``rtl/trk``) decides which
blocks read as deallocated, puts every back-end request on the one request
stream, and runs Dataset Management. It keeps a table of pending
deallocations, a hierarchical bitmap in controller DRAM behind a line cache,
and a walker that moves pending deallocations into the bitmap in the
background.

Design
------

Every operation passes one in-order pipeline.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Issue
     - Picks one operation a cycle. Firmware commands come first, then the
       unit queue (eight entries), then DSM inserts, and the walker takes any
       cycle left over. The walker goes ahead of units and inserts while an
       operation waits for a free table entry or a drain.
   * - Compare 1
     - Compares the unit's block range with all 256 entries. An insert writes
       its entry here.
   * - Compare 2
     - Classifies every entry (retire, trim left, trim right, split) and folds
       the per-entry lookup masks. A walker step computes its line operation.
   * - Table
     - Applies trims, splits and walker shrinks, and puts the back-end
       request on the queue.
   * - Bitmap
     - Reads and updates the path of lines in the cache and writes marks
       through to DRAM.

An operation that writes the table at the table stage squashes the younger
operations in the two compare stages, except inserts, and they are issued
again. A mark that lies inside one or more entries holds the table stage for
ten cycles while the largest end among them is found.

The entries sit in flops in 16 groups of 16, because every entry is compared
with the operation in every cycle. Each group compares, classifies and writes
its own entries, finds its lowest free entry, and finds the largest end among
its own containing entries five bits a cycle (eight cycles). The table then
takes the largest of four groups and, a cycle later, of the four results, so
the search still takes ten cycles. Compare 1 places each edge of an entry
against the unit by equality of its upper bits with those of the unit and of
the unit's next 16-block step, which gives the same offsets as a subtraction.
At most one of a mark commit, a step commit and an insert writes the table in
a cycle, because an insert waits at compare 1 while a mark or a step is at the
table stage, so all three share one write bus.

The pending-deallocate table holds 256 entries of ``[start, end)`` global
block indices. An insert takes the lowest free entry without a search, so
entries may overlap. A mark trims every entry that contains it to its left
part and adds one entry ``[write end, largest end)`` for the right parts.
Entries inside the write are retired and entries that overlap one side are
trimmed, so one free entry is always enough. A mark or an insert is admitted
only when the free entries cover it and every other allocating operation in
flight. Otherwise it waits at the issue stage and the walker takes priority.

Bitmap
~~~~~~

Level 0 holds one bit per block (1 written, 0 deallocated or unwritten).
Each higher level holds one bit per line of the level below, and a 0 there
means that the whole line below reads as deallocated whatever it holds. A
block reads written only when its bit is set at every level. Lines are 256
bits (32 bytes), so one line of level ``k`` covers 256\ :sup:`k+1` blocks.
Level 3 is kept in flops and written through to DRAM.

.. list-table:: Bitmap layout in DRAM
   :header-rows: 1

   * - Level
     - Byte offset from ``BITMAP_BASE``
     - Line index of global block ``g``
     - Size
   * - 3
     - ``0x0000_0000``
     - ``g >> 32``
     - 512 B (16 lines)
   * - 2
     - ``0x0010_0000``
     - ``g >> 24``
     - 128 KiB
   * - 1
     - ``0x0100_0000``
     - ``g >> 16``
     - 32 MiB
   * - 0
     - ``0x0400_0000``
     - ``g >> 8``
     - 8 GiB

Line ``i`` of a level is at ``BITMAP_BASE + offset + 32 * i``, and bit ``b``
of a line is byte ``b / 8``, bit ``b % 8``. The bitmap must read all zeros
when the tracker is first used. To deallocate a namespace or a block range
of one while the drive is in use, you use the format command (see Namespace
format), which passes through the table and the cache. Writing the bitmap
in DRAM directly is kept for bring-up only. It is allowed only while the
tracker is unused (no command in flight on any namespace and no table entry
pending) and must be followed by ``RELOAD``, because the level 3 flops and
the cached lines are not updated by it.

The walker takes the shortest entry found by a background scan of four
entries a cycle (a sweep of the table takes 64 cycles). The scan ranks an
entry whose deallocate waits for the back end after every other entry. At
the end of every sweep the walker moves to that sweep's choice unless a step
is in flight. When its entry retires or waits, it takes the last sweep's
first or second choice, the best two so far of the running sweep, or else
the entry that the scan passes, and it stays on a waiting entry when none of
these is left. A choice of the last sweep that turns out retired is dropped
until the next sweep closes. It applies one line operation per step, with
one step in flight. It first clears the partial level-0 lines at each end
of the entry, then the partial level-1 and level-2 lines, and then level-3
bits, 256 at a time. An entry of any length therefore retires in at most
six line operations and sixteen level-3 steps. Walker clears are written
back when a line is evicted or flushed.

The walker steps no entry until the back end has accepted the
``BE_DEALLOC`` requests that the entry's blocks come from (see Where requests
meet), so that no clear reaches the cache, and through it DRAM, before the
back end has taken the deallocate of its blocks. It steps the accepted
entries meanwhile.

Cache
~~~~~

The cache holds 256 lines from all levels in 64 sets of four ways. Level 0
lines use sets 0 to 31, level 1 lines sets 32 to 47 and level 2 lines sets 48
to 63. The line data sits in four single-port banks of 64 x 256 bits, one per
16 sets, so the three lines of one path are always in three different banks
and are read in one cycle. The tags are kept in flops, because the compare
stage reads three sets in every cycle.

.. list-table:: Set of a line
   :header-rows: 1

   * - Level
     - Set
     - Bank
   * - 0
     - ``{line[0], line[4:1]}``
     - 0 for even lines, 1 for odd lines
   * - 1
     - ``32 + line[3:0]``
     - 2
   * - 2
     - ``48 + line[3:0]``
     - 3

Neighbouring level 0 lines sit in different banks. A fill writes its bank in
the cycle it arrives, and a read that needs the same bank waits, so with
consecutive lines in one bank the fills of a burst would hold off the reads of
the lines just before them.

The cache is a pipeline that takes one operation a cycle. Its input queue
holds 32 operations in table-stage order. The last four feed the compare
stage, and the other 28 take operations while the compare stage is held
(all miss identifiers or park entries in use), so that the table stage
keeps passing reads, which need no cache operation, to the back-end queue.
The 28 waiting entries are about 3,300 flops.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Compare
     - Compares the path lines of the operation at the head of its input
       queue (a lookup, a mark or a walker step) with the tags of their three
       sets, and adds the DRAM address of each line.
   * - Decide
     - Checks the hazards below and picks a victim way for every missing
       line. An operation whose lines are all present and free goes on to the
       read stage. An operation with missing lines has all of them allocated,
       their DRAM reads queued, and is parked, in one cycle. One that finds a
       line being filled, or a line held by a parked operation, is parked.
   * - Replay
     - Holds a parked operation that is ready, and sends it to the read
       stage ahead of the decide stage.
   * - Read
     - Reads every line the operation uses, one bank each, in one cycle. A
       second entry behind it takes an operation that meets a fill on one of
       its banks in the cycle it arrives.
   * - Update
     - Applies the path rule, sets or clears bits and builds the lookup
       answer. Level 3 is read and written here, in pipeline order.
   * - Write
     - Writes changed lines back to their banks and, for a mark, through to
       DRAM in the order level 0, 1, 2, 3, one line a cycle, then queues the
       answer.

The decide stage takes an operation when the read stage will move, judged
from the write stage and the write-back engine only. A fill writes its bank in
the cycle it arrives unless the write stage writes a bank in that cycle, and a
read that needs the bank of a fill waits in the read stage's second entry.

The decide stage's check against lines written ahead of it is made one
cycle ahead. Each line of the operation that will be at the decide stage next
is compared with the line of the same level in every stage as it will be after
the cycle, and the results are registered. A line belongs to the sets of one
level, so no other compare is needed. The replay stage compares its lines with
the stages in the same way, in its own cycle.

The victim ways of an operation are chosen one cycle ahead, while it is in the
compare stage or while it waits in the decide stage, from the lines that are
still in flight after that cycle. The decide stage's own operation is the only
one that can make a way unusable in between, so its lines are left out of the
choice for the operation behind it. A way freed in that cycle is used a cycle
later.

The tags change only when the decide stage allocates. The compare stage
therefore corrects its result for the lines that the decide stage allocates in
the same cycle: a line just allocated counts as a hit on its new way, and a
line just evicted counts as a miss. The decide stage uses the level 3 bit as
it was one cycle before. A level 3 write in that cycle is still in the write
stage, which holds the decide stage (see the rules below).

A lookup reads no line when its level 3 bit is 0 and its level 2 line is not
in the cache, because no operation ahead of it can then touch that part of the
bitmap, and it answers all blocks deallocated. Otherwise a lookup or mark uses
all three lines of its path. A mark under a level 3 bit of 0 starts its
missing lines at zero without a DRAM read.

Parked operations and misses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At most 48 operations are parked and 48 line reads are outstanding (DRAM read
IDs 0 to 47). The decide stage takes one miss identifier for each missing line
of an operation from a free list and queues the line reads in level order. An
eight-entry read queue issues one read a cycle. A read waits at the head of the
queue while a DRAM write of its line is outstanding. A fill frees its
identifier.

Each parked operation records, for each of its lines, whether it waits for a
fill and the youngest operation parked on that line before it. An operation is
ready when none of its lines waits for a fill and every operation ahead of it on
its lines has been taken into the replay stage. The replay stage holds one
operation and passes operations to the read stage in the order it takes them,
so operations on one line keep their order. Ready operations are taken lowest
entry first, and operations on other lines pass a waiting one. A parked
operation keeps its lines from eviction.

These rules keep the pipeline in order where it matters.

* An operation waits at the decide or replay stage while an operation ahead
  of it in the read, update or write stage may write one of its lines. A lookup
  or mark also waits while an operation ahead may write its level 3 line.
  There is no bypass, so a line is read only after the last write to it has
  reached its bank.
* A line is never evicted while it is being filled, held by a parked
  operation, or used by an operation in the replay, read, update or write
  stage. A clean way is preferred. A dirty victim is first written back to
  DRAM, which holds the decide stage for a few cycles.
* A line read is not issued while a write of the same line is outstanding, so
  a fill never overtakes a write-back.
* A mark writes its changed lines through in the order level 0, 1, 2, 3 on
  one AXI write ID, so a child line reaches DRAM before its parent bit. Its
  answer waits until every DRAM write issued up to its last one is
  acknowledged.
* Walker clears are written back when a line is evicted or flushed.

The decide stage holds its operation, and the compare stage holds the next,
while a line it uses may be written ahead of it, while a missing line has no
victim way or only a dirty one, while fewer miss identifiers or read queue
entries are free than it has missing lines, while all 48 park entries are full,
and while a flush or reload waits for the cache to empty. Parked operations
keep replaying meanwhile.

A cold lookup holds its miss identifier for about 64 cycles with 60-cycle DRAM
reads (the read queue, the AR register, the DRAM, the R slice and the fill) and its park
entry for a few cycles more. With levels 1 and 2 cached, the 48 identifiers and
entries therefore sustain about 0.7 cold lookups a cycle. A lookup whose three
lines all miss needs three reads, which gives about one lookup every 4.5 cycles.

Bitmap DRAM errors
~~~~~~~~~~~~~~~~~~

A read error (SLVERR or DECERR) fills the line with ones. Every block of the
line then reads as written, which is the safe answer because the back end
flags a block it holds no data for and the block is filled. Lookups on the
line answer without ``err``, and a later mark writes the line through as it
stands. A failed level 3 read during ``RELOAD`` also loads the line as ones,
so every lookup under it goes on to its level 2 line, and a stale level 2
line can only make a deallocated block read as written.

Every line write is kept, address and data, from the cache's request until
DRAM answers it OKAY. A write answered SLVERR or DECERR is sent again, and so
is every write queued behind it, in their first order, once the B responses
of the writes already sent have arrived. A later write of a line therefore
never lands ahead of an earlier one, and a mark still answers only after
every write up to its own has landed. While a write of a line is kept, the
cache does not read the line (see the rules above), so nothing is answered
from a stale DRAM copy.

Every failed attempt is charged to its own write, including the failures of
the writes behind a failed one whose responses arrive while they are sent
again. A write fails at most ``RETRIES`` + 1 times. ``RETRIES`` is a
parameter of ``bnv_trk_dram`` and is 4 in every build, so a write gets five
attempts. A write whose last attempt fails behind another failed write is
not sent again and is given up once every write ahead of it has landed or
been given up. A write can still be sent more often without failing,
because each resend of a failed write sends every write behind it again.
A retry that lands leaves no error record, and the mark answers as usual.

Each write causes at most ``RETRIES`` resends of itself and the writes
behind it, and the ring holds 16 writes, so a write waits for at most 64
resends. A resend takes the write response latency *L* plus one cycle for
each write behind the failed one and a few cycles of turnaround. Without AW
or W backpressure, every write therefore lands or is given up within
65 x (*L* + 20) cycles of entering the ring, 3,900 cycles at *L* = 40 and
7,800 cycles at *L* = 100. The tracker is not idle meanwhile, so the
controller's quiescence time after CC.EN is cleared grows by this much when
DRAM fails writes. When DRAM fails every write, the writes fail together and
are given up after five rounds. With 16 writes and *L* = 40 the last mark
answered 973 cycles after the first was sent (``make test``, tracker
testbench, ``DramRetryBoundTest``).

When the last attempt fails too, the write is given up:

* it counts as landed, so the marks behind it answer without ``err`` and
  nothing waits for it;
* a Write Fault record is queued with the line's DRAM address;
* the tracker enters its fatal state (``o_fatal``), which sets CSTS.CFS at
  the top level;
* the line is held as failed.

A read of a failed line is sent to DRAM, but whatever DRAM answers, it
reaches the cache as a failed read. As with any read error, the line is
filled with ones, ``o_evt.dram_err`` pulses, and an Unrecovered Read Error
record names the line. Every bit of the line then reads as set, so a
written block returns the back end's data and never fill data. A
deallocated block of the line whose bits above are set reads as written
too. The back end returns it as holding no data, so it is filled, and a
Read with DULBE set ends with 87h on it, as for any block that the back end
flags as holding no data (see the scheduler's Fill rules). A line stays failed
until a later write of it lands. Note that a line refilled with ones is
written again only when a walker clear or a mark changes it. The tracker
holds up to four failed lines (parameter ``FAIL_LINES``), which you read in
``FAIL_STATUS`` and ``FAIL_LINE_LO`` / ``FAIL_LINE_HI``. Once a fifth line
is given up, ``FAIL_STATUS.OVERFLOW`` is set and every line read is
answered as failed until a hard reset.

The fatal state holds until a hard reset. A controller reset does not clear
it, and CSTS.CFS stays set across it, because the DRAM copy of a failed
line stays stale. Operations keep running in the fatal state with the
answers above.

A hard reset clears the fatal state and the held lines, and loses the
writes being retried. The DRAM copy of a line that was given up stays
stale, so a written block of it may read as deallocated after the reset.
The Write Fault records are no reliable list of these lines, because a
record can be dropped here or overwritten in the error log. You repair the
bitmap as follows:

1. Clear CC.EN and wait for CSTS.RDY to clear, so that no further write is
   given up.
2. Read ``FAIL_STATUS``, and for each ``LINE_VALID`` bit the line's DRAM
   address in ``FAIL_LINE_LO`` and ``FAIL_LINE_HI``.
3. Assert the hard reset.
4. If ``OVERFLOW`` was clear, write each line read in step 2 in DRAM as all
   ones and set its bit in the line of every level above it. Every block of
   the line then reads as written, as after a read error.
5. If ``OVERFLOW`` was set, the addresses of some lines are lost. Rebuild
   the bitmap from the FTL's mapping, or write as ones, at every level,
   every line that covers a block of an active namespace.
6. Write ``BITMAP_BASE`` and set ``RELOAD``.

``RELOAD`` is refused while the tracker is in its fatal state, because the
DRAM copy stays stale until the repair. The write of ``TRK_CTRL.RELOAD``
then starts nothing, ``RELOAD_BUSY`` stays clear and
``TRK_STATUS.RELOAD_REFUSED`` is set until the hard reset. Firmware that
polls ``RELOAD_BUSY`` alone sees such a reload end at once, so check
``RELOAD_REFUSED`` as well.

A write being retried at a hard reset is lost with the writes behind it.
Their marks have not answered, so their blocks may read either way after
the reset, as for any write in flight. Note that a write behind a failed
one may have landed already, so a parent bit can reach DRAM ahead of its
child line in this case. Blocks of that child line that were deallocated
earlier may then read as written after the reset, and the back end returns
them as holding no data.

Every read error and every failed write attempt pulses ``o_evt.dram_err``.
Error log records are queued on ``o_err`` (up to four, and a record that
finds the queue full is dropped while its event still counts).

.. list-table:: Error log record of a bitmap DRAM error
   :header-rows: 1

   * - Field
     - Read error
     - Write error
   * - ``sqid``, ``cid``
     - FFh, FFFFh
     - FFh, FFFFh
   * - ``status``
     - Unrecovered Read Error (SCT 2h, SC 81h)
     - Write Fault (SCT 2h, SC 80h)
   * - ``ns``
     - 0
     - 0
   * - ``lba``
     - DRAM byte address of the line
     - DRAM byte address of the line

Size parameters
~~~~~~~~~~~~~~~

The figures above are those of the default build. The tracker takes the
parameters below, whose defaults give the full size. Every port keeps its
full width at any size, and the reduced sizes of the unit-by-unit layout are
set in ``syn/sizes.mk``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - What it sizes
     - Allowed values
   * - ``NAMESPACES``
     - 32
     - Namespace table entries that a format reads. A format of an NSID above
       ``NAMESPACES`` ends with the namespace error. Unit operations and DSM
       jobs must carry a namespace below ``NAMESPACES``.
     - 1 to 32
   * - ``ENTRIES``
     - 256
     - Pending-deallocate table entries, in 16 groups from 64 entries up and
       in one group below
     - a power of two, at least 4
   * - ``SETS``
     - 64
     - Cache sets of four ways. Level 0 keeps the lower half of the sets,
       level 1 the third quarter and level 2 the last quarter, and each bank
       holds a quarter of the sets.
     - a power of two, at least 8
   * - ``PARK_DEPTH``
     - 48
     - Parked operations
     - at least 2
   * - ``MISS_IDS``
     - 48
     - Line reads outstanding (DRAM read IDs from 0). The IDs of ``RELOAD``
       stay at 48 to 63.
     - 3 to 48
   * - ``WAIT_DEPTH``
     - 28
     - Operations waiting for the compare stage
     - at least 1

With a smaller table a DSM command waits longer for free entries, and with a
smaller cache, park or miss set lookups miss and wait more often, so the
latency and throughput figures of this document hold at the default size
only.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Behaviour
   * - ``i_op`` / ``o_rsp``
     - ``TRK_LOOKUP`` answers with the deallocated mask of ``nblocks`` blocks
       from ``glba``. ``TRK_READ`` puts a ``BE_READ`` on the stream and
       answers when the back end accepts it. ``TRK_MARK`` puts a ``BE_WRITE``
       on the stream and answers when its bitmap writes are acknowledged.
       ``TRK_FLUSH`` puts a ``BE_FLUSH`` on the stream. With ``drain`` set it
       first waits until the walker has retired every entry, and after the
       ``BE_FLUSH`` it writes back every dirty line and answers once DRAM
       has acknowledged every write-back. Answers carry ``op`` and ``uid``,
       and their order across operations is free.
   * - ``o_be_req``
     - The only source of back-end requests, in table-stage order.
       ``BE_DEALLOC`` carries the range start in ``glba``, the range length
       in ``nblocks`` and no slot.
   * - ``i_dsm`` / ``o_dsm_done``
     - One job at a time. ``o_drd`` reads words ``0 .. nr/2`` of the slot
       twice, at most four reads outstanding.
   * - ``o_hint``
     - One record per processed range, in range order, during the second
       pass.
   * - DRAM AXI
     - Single-beat 32-byte bursts. Writes use ID 0. Reads use IDs 0 to 47 for
       misses and 48 to 63 for ``RELOAD``. A response with an ID that has
       nothing outstanding is dropped and pulses ``o_evt.stale_dram_rsp``.
       A read is outstanding from its AR handshake, so an R beat with the
       ID that AR still presents is dropped as well. The ID stays reserved
       from the cycle its read is placed on AR until its R beat.
       ``o_dram_bready`` is low in the cycles in which a write given up
       behind another failed write retires, because the next B response
       belongs to a later write.
       Read responses pass a two-entry register slice before the cache, so
       ``o_dram_rready`` comes from flops and a fill reaches the cache one
       cycle after its R beat.
   * - ``o_err`` / ``o_err_valid``
     - Error log records of bitmap DRAM errors, valid/ready. At the top
       level they reach the exception path in the cycles that the command
       table leaves free.
   * - ``o_fatal``
     - The fatal state: high from the cycle after a line write is given up
       until a hard reset. At the top level it is ORed into CSTS.CFS.
   * - ``o_idle``
     - Pipeline, cache, DSM engine and format engine empty, no DRAM transaction
       outstanding or being retried, nothing queued. Pending entries and dirty
       lines may remain.

A lookup or mark must not cross a 256-block boundary. Namespace bases that
are multiples of eight meet this for every unit.

Registers
---------

All registers reset to zero. Reads are answered two cycles after the request.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
     - Bits
     - Access
     - Meaning
   * - 0x200
     - ``BITMAP_BASE_LO``
     - 31:0
     - RW
     - DRAM byte address of the bitmap, low word
   * - 0x204
     - ``BITMAP_BASE_HI``
     - 7:0
     - RW
     - Bits 39:32 of the address
   * - 0x208
     - ``DMRL``
     - 7:0
     - RW
     - Ranges limit, 0 for none
   * - 0x20C
     - ``DMRSL``
     - 31:0
     - RW
     - Range size limit in blocks, 0 for none
   * - 0x210
     - ``DMSL_LO``
     - 31:0
     - RW
     - Size limit in blocks, low word, 0 for none
   * - 0x214
     - ``DMSL_HI``
     - 31:0
     - RW
     - Size limit, high word
   * - 0x218
     - ``DSM_CTRL.SUPPORT_VARIANTS``
     - 0
     - RW
     - 1 processes what the limits allow, 0 fails with 83h
   * - 0x21C
     - ``TRK_CTRL.RELOAD``
     - 0
     - W1S
     - Read level 3 back from DRAM. Refused in the fatal state (see Bitmap
       DRAM errors).
   * - 0x21C
     - ``TRK_CTRL.FLUSH``
     - 1
     - W1S
     - Retire every entry and write back every dirty line
   * - 0x220
     - ``TRK_STATUS.RELOAD_BUSY``
     - 0
     - RO
     - Reload in progress
   * - 0x220
     - ``TRK_STATUS.FLUSH_BUSY``
     - 1
     - RO
     - Firmware flush in progress
   * - 0x220
     - ``TRK_STATUS.ENTRIES``
     - 16:8
     - RO
     - Table entries in use, a few cycles late
   * - 0x220
     - ``TRK_STATUS.FATAL``
     - 2
     - RO
     - The fatal state (``o_fatal``)
   * - 0x220
     - ``TRK_STATUS.RELOAD_REFUSED``
     - 3
     - RO
     - A ``RELOAD`` was refused in the fatal state. Cleared by a hard reset.
   * - 0x224
     - ``FMT_SLBA_LO``
     - 31:0
     - RW
     - First LBA of the format range, low word
   * - 0x228
     - ``FMT_SLBA_HI``
     - 31:0
     - RW
     - First LBA, high word
   * - 0x22C
     - ``FMT_NLB_LO``
     - 31:0
     - RW
     - Blocks to format, low word, 0 (with the high word) for the rest of
       the namespace
   * - 0x230
     - ``FMT_NLB_HI``
     - 31:0
     - RW
     - Blocks to format, high word
   * - 0x234
     - ``FMT_CTRL.NSID``
     - 5:0
     - RW
     - Namespace to format (1 to 32)
   * - 0x234
     - ``FMT_CTRL.HINT``
     - 8
     - RW
     - 1 sends one hint record per piece
   * - 0x234
     - ``FMT_CTRL.START``
     - 31
     - W1S
     - Starts a format with the values above. Reads 0.
   * - 0x238
     - ``FMT_STATUS.BUSY``
     - 0
     - RO
     - Format in progress
   * - 0x238
     - ``FMT_STATUS.DONE``
     - 1
     - RO
     - The last format has ended. Cleared by ``START``.
   * - 0x238
     - ``FMT_STATUS.ERROR``
     - 3:2
     - RO
     - Outcome of the last format (table below). Cleared by ``START``.
   * - 0x238
     - ``FMT_STATUS.NSWR``
     - 4
     - RO
     - A write to the table entry of the namespace under format was refused
       (see Namespace attributes). Cleared by ``START``.
   * - 0x23C
     - ``FAIL_STATUS.LINE_VALID``
     - 3:0
     - RO
     - Bit ``i`` is set while ``FAIL_LINE[i]`` holds a line given up. Cleared
       when a later write of the line lands, and by a hard reset.
   * - 0x23C
     - ``FAIL_STATUS.OVERFLOW``
     - 8
     - RO
     - A line was given up while every ``FAIL_LINE`` register was in use.
       Cleared by a hard reset.
   * - 0x2C0 + 8i
     - ``FAIL_LINE_LO[i]``
     - 31:0
     - RO
     - DRAM byte address of held line ``i`` (0 to 3), low word, 0 when not
       valid
   * - 0x2C4 + 8i
     - ``FAIL_LINE_HI[i]``
     - 7:0
     - RO
     - Bits 39:32 of the address
   * - 0x240 + 8i
     - ``RULE80_MASK[i]``
     - 31:0
     - RW
     - Rule ``i`` (0 to 15) is active when the mask is nonzero
   * - 0x244 + 8i
     - ``RULE80_VALUE[i]``
     - 31:0
     - RW
     - A range matches when ``cattr & mask == value``
   * - 0x300 + 16j
     - ``RO82_START_LO/HI``
     - 35:0
     - RW
     - Start of read-only range ``j`` (0 to 7), global block index, high
       word at +4
   * - 0x308 + 16j
     - ``RO82_END_LO/HI``
     - 35:0
     - RW
     - End (exclusive), high word at +0xC

Dataset Management
------------------

The engine reads the range list twice. Each 16-byte range holds the context
attributes in bytes 3:0, the length in bytes 7:4 and the starting LBA in bytes
15:8. The first pass clips every range as the Dataset Management reference
document ("NVMe Told Lightly: the Dataset Management Command", a Chinese
article) describes in its section three, "Limits of Dataset Management".

* Ranges numbered at or above ``DMRL`` are not processed.
* Blocks at offsets at or above ``DMRSL`` within a range are not processed.
* Blocks whose offset plus the processed blocks of earlier ranges is at or
  above ``DMSL`` are not processed. Earlier ranges count with their clipped
  lengths, which gives the reference's example (``DMSL`` 200 over 120 and
  100 blocks processes all of range 0 and the first 80 blocks of range 1).
* A limit of 0 means no limit, and each limit applies on its own.

A range is processed when its clipped length is nonzero. A range numbered
at or above ``DMRL`` is excluded whatever its length. With
``SUPPORT_VARIANTS`` clear, any excluded block or range fails the command
with 83h, so a command that fits its limits exactly (a range of exactly
``DMRSL`` blocks, say) succeeds. The processed ranges are then checked, and
the first failing check in this order gives the status.

.. list-table::
   :header-rows: 1

   * - Order
     - Check
     - Status
   * - 1
     - A limit excluded a block or range, variants bit clear
     - 83h (SCT 1h)
   * - 2
     - ``slba + clipped length > nsze``
     - 80h (SCT 0h, LBA Out of Range)
   * - 3
     - A rule with a nonzero mask matches the context attributes
     - 80h (SCT 1h)
   * - 4
     - With AD set, the range overlaps a read-only range
     - 82h (SCT 1h)

A failed command touches no range, writes no hint record and puts no
request on the stream. Otherwise the second pass writes one hint record per
processed range (``ns``, ``slba``, clipped ``nlb``, ``cattr``, ``ad``,
``idr``, ``idw``) and, with AD set, inserts ``[nsi.base + slba, +clipped
length)`` with its ``BE_DEALLOC``. ``o_dsm_done`` follows once the back end
has accepted the last deallocate request, so reads see every range at once.

Namespace format
----------------

The format command deallocates a whole namespace, or any block range of
one, through the same path as a Dataset Management range. You use it for a
Format NVM, a sanitize or any firmware-initiated deallocation while other
namespaces carry I/O.

You program it like this:

1. Write ``FMT_SLBA`` and ``FMT_NLB``. An ``FMT_NLB`` of 0 formats from
   ``FMT_SLBA`` to the end of the namespace, so ``FMT_SLBA`` 0 and
   ``FMT_NLB`` 0 format the whole namespace.
2. Write ``FMT_CTRL`` with ``NSID``, ``HINT`` and ``START`` set.
3. Poll ``FMT_STATUS`` until ``BUSY`` is 0 and ``DONE`` is 1, then read
   ``ERROR``.
4. To have the bitmap in DRAM clean, set ``TRK_CTRL.FLUSH`` and poll
   ``TRK_STATUS.FLUSH_BUSY`` until it is 0.

``START`` sets ``BUSY`` and clears ``DONE`` and ``ERROR`` in the cycle after
the write. A ``START`` written while ``BUSY`` is 1 is ignored, and the
running format goes on with its own values. The other format registers can
be rewritten at any time, because the values are taken at ``START``.

Namespace attributes
~~~~~~~~~~~~~~~~~~~~

The format engine reads ``NSZE``, ``BASE``, ``LBADS4K``, ``META8`` and
``ACTIVE`` of the namespace from the namespace table of the command table
(``i_nsi`` and ``i_ns_active``) in the cycle after ``START``, and keeps only
those values until ``DONE``. A hard reset clears the table.

While ``BUSY`` is 1 the entry of the namespace under format (0x3000 +
32(``NSID`` − 1), all eight words) is locked. The tracker drives
``o_ns_lock_valid`` with ``o_ns_lock_ns`` = ``NSID`` − 1 from the cycle
after ``START`` until ``BUSY`` clears, and the namespace table refuses every
firmware write to any word of that entry:

* the entry keeps its old value;
* the firmware port answers the write with SLVERR;
* ``FMT_STATUS.NSWR`` is set and stays set until the next ``START``.

Writes to every other entry are taken as usual during the format. A
``START`` with an ``NSID`` of 0 or above 32 locks no entry. The entry of a
namespace whose ``ACTIVE`` bit is 0 is locked for the few cycles until the
format ends with ``ERROR`` 1. A write is judged in the cycle it is on the
configuration bus, so a write in the cycle after ``START`` is already
refused, and one in the cycle after ``BUSY`` clears is taken.

.. list-table:: Namespace table ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_nsi[32]``
     - In
     - Namespace attributes of every entry (``ns_info_t``)
   * - ``i_ns_active``
     - In
     - ``ACTIVE`` bit of every entry
   * - ``o_ns_lock_valid``
     - Out
     - An entry is locked by the running format
   * - ``o_ns_lock_ns``
     - Out
     - Index (``NSID`` − 1) of the locked entry
   * - ``i_ns_wr_refused``
     - In
     - The namespace table refused the write on the bus in this cycle

Checks and clipping
~~~~~~~~~~~~~~~~~~~

The first failing check in this order ends the format with ``DONE`` set and
the error code in ``ERROR``. A failed format inserts nothing, sends no hint
record and puts no request on the stream.

.. list-table::
   :header-rows: 1

   * - ``ERROR``
     - Condition
   * - 0
     - No error
   * - 1
     - ``NSID`` is 0, above 32, or names an entry whose ``ACTIVE`` bit is 0
   * - 2
     - ``FMT_SLBA`` is at or above ``NSZE`` (this includes every range of a
       namespace with ``NSZE`` 0)
   * - 3
     - A shutdown is in progress (``i_ctrl.shutdown`` is set when ``START``
       is written)

A range that starts inside the namespace and ends past it is clipped to
``[FMT_SLBA, NSZE)`` without an error, and so is an ``FMT_NLB`` of 0.

Pieces
~~~~~~

The clipped range is cut into pieces of at most 2\ :sup:`31` blocks. The
first piece starts at ``FMT_SLBA`` and every later piece starts where the
one before ended. A namespace of up to 2\ :sup:`31` blocks is formatted in
one piece. Each piece, in LBA order, is handled like a processed DSM range
with AD set:

* It is inserted into the pending-deallocate table as
  ``[BASE + slba, BASE + slba + nlb)`` through the insert path. It waits
  for a free entry like a DSM insert, the walker retiring the shortest
  entry meanwhile, and it never replaces a live entry.
* At the table stage a ``BE_DEALLOC`` goes on the back-end stream with
  ``ns`` = ``NSID`` − 1, ``glba`` = ``BASE + slba``, ``nblocks`` = the
  piece length, ``lbads4k`` and ``meta8`` from the namespace, and slot,
  generation, ``fua`` and ``deac`` zero.
* With ``HINT`` set, one hint record goes to ``o_hint`` before the piece is
  inserted, with ``ns`` = ``NSID`` − 1, ``slba`` and ``nlb`` of the piece,
  ``cattr`` 0, ``ad`` 1, ``idr`` 0 and ``idw`` 0. With ``HINT`` clear no
  record is sent.

``DONE`` is set, and ``BUSY`` cleared, once the back end has accepted the
``BE_DEALLOC`` of the last piece. From then on every lookup of a block of
the range reports it deallocated until the block is written again. The
walker then clears the range through the hierarchy in the background, in at
most six line operations and sixteen level 3 steps per piece, and the
``FLUSH`` of step 4 waits for that and writes every dirty line back.

A format and a DSM command never interleave. A format waits for the DSM
command in progress to send its done, and the DSM engine takes no new job
(``o_dsm_ready`` low) from the cycle after ``START`` until ``DONE``. A DSM
command's hint records and requests therefore never mix with those of a
format.

Reads and writes of the range
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each block's outcome follows the order of its ``BE_WRITE`` and
``BE_DEALLOC`` requests on the back-end stream, which is the table-stage
order of the mark and the insert.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Read of a formatted block after ``DONE``, not written since
     - Deallocated. The read path fills it as the namespace's DRB selects
       (00h for 001b and 000b, FFh for 010b, and the PI rules of the
       protection engine), and with DULBE set a Read, Verify or Compare
       that touches it ends with 87h.
   * - Read of a block of the range before ``DONE``
     - The block's earlier contents or deallocated, each block on its own.
       A lookup that reaches the compare stage after the piece's insert
       reports deallocated.
   * - Write whose mark reaches the table stage after the piece's insert
     - The mark trims the entry, its ``BE_WRITE`` follows the
       ``BE_DEALLOC``, and the block reads the written data. The walker
       never clears it.
   * - Write whose mark reaches the table stage before the piece's insert
     - The insert covers the block, its ``BE_DEALLOC`` follows the
       ``BE_WRITE``, and the block reads deallocated.
   * - Read, write or DSM command on another namespace, or on blocks of the
       same namespace outside the range
     - Not affected. They run while the format inserts, and only a DSM
       command waits as described above.

If you need the result of a Format NVM, where every block reads
deallocated, you stop I/O to the namespace before ``START``. Otherwise a
write that races the format ends either way, and both the tracker and the
back end agree on which.

Resets and shutdown during a format
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - Controller reset (CC.EN cleared)
     - The format goes on. ``o_idle`` stays low until ``DONE``, so CSTS.RDY
       clears only after the last piece's ``BE_DEALLOC`` has been accepted.
   * - Shutdown
     - The shutdown waits for idle, so its drain flush follows the last
       piece. When SHST reaches 10b the range is clean in DRAM, unless
       CSTS.CFS or ``TRK_STATUS.FATAL`` is set. Either means that a line
       write may have been given up (see Bitmap DRAM errors) and the bitmap
       in DRAM may not be clean, so you read ``FAIL_STATUS`` before you
       save the bitmap.
   * - ``START`` during a shutdown
     - The format ends at once with ``ERROR`` 3 and sends nothing, because
       its deallocates could follow the drain flush. After the controller
       reset that ends the shutdown you can start it again.
   * - Hard reset
     - The format and its registers are lost. Pieces whose ``BE_DEALLOC``
       the back end accepted stay deallocated in the back end (its
       ``nodata`` flag marks them), and later pieces keep their contents.
       Walker clears that were not flushed leave blocks marked written in
       DRAM. Such blocks still read as deallocated, because the back end
       flags them as holding no data, but the bitmap is not clean. After the
       ``RELOAD`` you start the format again with the same values. A format
       may be repeated at any time with the same result.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Lookup and insert on one block
     - Whichever reaches the compare stage first is first. A lookup answered
       before the DSM completes may report either state.
   * - Mark and insert on one block
     - Table-stage order decides, and the back-end stream shows the same
       order. A later mark trims the entry, a later insert covers the write.
   * - Mark and walker step on one entry
     - The step uses the entry as it stands at the table stage, so a clear
       never covers a block written by an earlier mark.
   * - Walker step and an insert whose ``BE_DEALLOC`` is not accepted
     - No step is issued on the insert's entry until the back end has
       accepted its ``BE_DEALLOC``. A write that splits such an entry gives
       its right part the same wait, which ends once every insert issued
       before the split is accepted. Other entries are stepped meanwhile.
       While the back end holds ``i_be_req_ready`` low, an insert waits at
       the table stage once the four-entry back-end queue is full, and the
       pipeline stops behind it. The walker, a firmware ``FLUSH``
       (``FLUSH_BUSY`` stays 1), a draining ``TRK_FLUSH``, a mark or insert
       that needs a free entry, and the unit operations queued behind them,
       lookups included, then wait for the back end as well.
   * - Two operations on one bitmap line
     - Applied in pipeline order. Operations on other lines may pass a
       parked one, so answers of different lines leave in any order.
   * - Format piece and lookup, mark or DSM insert on one block
     - As for a DSM insert, table-stage order decides, and the back-end
       stream shows the same order.
   * - Format and DSM command
     - Never interleaved. The format waits for the DSM command in
       progress, and the next DSM job waits for ``DONE``.
   * - ``START`` while a format is ``BUSY``
     - Ignored.
   * - ``FLUSH`` and a format
     - A ``FLUSH`` set after ``DONE`` covers the whole range. One set
       before ``DONE`` covers every piece inserted before its drain ends
       and may leave later pieces in the table.
   * - Fill and writeback of one line
     - The fill is requested only after the writeback is acknowledged.
   * - Mark answers and DRAM writes
     - A mark answers only after every DRAM write issued before its own
       last write is acknowledged.

Errors, resets and modes
------------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - DRAM read error
     - Line filled with ones, ``o_evt.dram_err`` pulses, error record
   * - DRAM write error
     - The write and every write behind it are sent again. After its fifth
       failed attempt a write counts as landed, an error record is queued,
       the fatal state is entered, the line is held in ``FAIL_LINE`` and
       reads of it return as failed (see Bitmap DRAM errors).
       ``o_evt.dram_err`` pulses on every failed attempt.
   * - Stale DRAM response
     - Dropped, ``o_evt.stale_dram_rsp`` pulses
   * - ``i_ctrl.clear``
     - Nothing. Table, cache and level 3 are kept.
   * - ``i_ctrl.enable`` low
     - The walker issues no background steps. It still runs for an operation
       that waits for a free entry or a drain. Operations already queued
       finish, and ``RELOAD`` and firmware ``FLUSH`` still run.
   * - Hard reset
     - Table, cache, parked operations, queued error records, level 3, a
       format in progress and its namespace values are lost, and so are
       the fatal state, the held lines, ``RELOAD_REFUSED`` and the writes
       being retried. You must write
       ``BITMAP_BASE`` and set ``RELOAD`` before enabling the controller.
       Every port accepts a transfer in the first cycle after reset.

After a hard reset, marks are safe because they were written through before
their answers. Walker clears that never reached DRAM leave blocks marked
written, so their reads go to the back end, which flags them as holding no
data. A clear that did reach DRAM covers only blocks whose ``BE_DEALLOC`` the
back end had accepted, so no block reads deallocated while the back end
still holds its data. A hard reset must be asserted together with the DRAM
port, because a read answered after the reset could carry an ID that is in
use again.

Decisions
---------

These points are not fixed by the requirements and were settled as follows.

* ``DMSL`` counts the clipped lengths of earlier ranges.
* A range is processed only when its clipped length is nonzero, so a
  zero-length range gets no hint record and no checks.
* 83h is returned only when a block or range is actually excluded, so a
  command that meets a limit exactly succeeds.
* When several checks fail, the status follows the order of the check table.
* While the controller is disabled only background walker steps stop,
  because ``RELOAD`` runs before enabling and queued operations must finish
  for the controller to go idle.
* A DRAM read error reads as written, so the back end's no-data flag
  decides the block. A DRAM write error is retried, and a write given up
  leaves its line failed, so that the line reads as written rather than
  from its stale copy. Both are reported with an error log record that
  names the line, not a command, and a write given up also sets CSTS.CFS.
* A mark whose own write was given up answers without ``err``, so its host
  command completes with success. The answer queue holds only the sequence
  number of a mark's last write, and finding out whether one of its writes
  was given up would need its first number as well and a compare with every
  give-up in each queue entry. The host data was written, and only the
  bitmap copy is stale, which CSTS.CFS, the error record and the held lines
  report and the repair restores.
* Answers on ``o_rsp`` may leave out of order, matched by ``op`` and
  ``uid``.
* A unit operation must stay within one 256-block line.
* A format range past the end of the namespace is clipped, as a DSM range
  is not, because ``FMT_NLB`` 0 already means the rest of the namespace and
  a Format NVM covers exactly that.
* Format pieces are at most 2\ :sup:`31` blocks so that each fits the
  32-bit ``nblocks`` of a ``BE_DEALLOC`` and of a hint record.
* A format holds off DSM jobs instead of sharing the insert port with them,
  so the hint queue keeps the records of one command together and each
  engine counts only its own accepted deallocates.
* Each entry keeps the 4-bit number of its insert, and the walker waits
  for that insert's ``BE_DEALLOC`` only. The right part of a split that
  cuts a waiting entry takes the newest number issued rather than the
  youngest of the cut entries, which would need a modular compare over all
  of them. It may therefore also wait for inserts issued after those it
  comes from, at most seven accepts in all. An accepted entry whose number
  comes round again waits until the insert that now holds the number is
  accepted.

Verification
------------

The testbench in ``dv/unit/trk`` drives the tracker with cocotb, pyuvm and
Verilator (``pytest dv/unit/trk/test_trk.py``). Its harness also holds the
namespace table of the command table (``bnv_ns_table``) on the same
configuration bus, wired to the format engine as at the top level. Each test is a ``uvm_test``
that puts its seed and backpressure settings in the configuration database,
and the ``uvm_env`` builds the harness component from them. Its model in ``trk_model.py`` gives the
deallocated mask of every lookup, the DSM status, hint records,
deallocate requests and the namespace table writes refused during a format, and a back end that applies the request stream per
block in order. DRAM is modelled with the AXI channel classes and sparse
memory of cocotbext-axi, because its ``AxiRam`` has no read-latency setting.
Reads return after 60 cycles plus up to 20 random cycles, read and write
errors can be injected per line, and every stream has random backpressure.
All 44 tests pass with fixed seeds. The build directory is
``build/trk``, ``TRK_TESTCASE`` selects tests by class name (``LineOrderTest``,
for example), and ``TRK_SEED`` offsets the seeds of the random mixes and
races. The offsets 101 and 202 passed before the cache was split into
compare and decide stages and were not run since.

``TRK_PARAMS`` builds the tracker at other sizes, in a build directory of
its own, from ``NAME=VALUE`` pairs of the size parameters (``TRK_PARAMS="NAMESPACES=4
ENTRIES=8 SETS=16 PARK_DEPTH=8 MISS_IDS=8 WAIT_DEPTH=4"`` for the layout
size). At that size ``LookupMarkTest``, ``DsmWorkedExamplesTest``,
``DsmFailuresTest``, ``RandomMixTest``, ``HardResetTest``,
``FormatHardResetTest``, ``ResetMidTrafficTest``, ``RacesTest`` and
``LineOrderTest`` pass. ``Dsm256MaxTest``, ``FullTableWriteTest``,
``OverlapOneFreeTest`` and ``FirmwareFlushTest`` fail, because they expect
the 256 entries of the default table (a table of 256 entries in use, or the
800-cycle bound of a 256-range deallocate). The other tests were not run at
that size.

.. list-table:: Measured results
   :header-rows: 1

   * - Case
     - Result
     - Bound in the test
   * - 2,000 random lookups over cold level-0 lines, 60-cycle DRAM reads
     - 0.503 lookups a cycle (3,974 cycles), 48 DRAM reads outstanding
     - at least 0.25
   * - 64 lookups that hit
     - 75 cycles
     - 64 plus 40 cycles of latency
   * - Burst of 128 lookups over 64 cold lines
     - 482 cycles to drain, 48 DRAM reads outstanding
     - 700 cycles
   * - Burst of 128 lookups over 128 cold level-0 lines, levels 1 and 2
       cached (``ColdLineBurstTest``)
     - 247 cycles (0.518 lookups a cycle), 128 DRAM reads
     - 256 cycles (0.5 lookups a cycle)
   * - A lookup and a read of each of 128 commands on cold level-0 lines,
       offered back to back, each read eight lookups behind its own
       (``ColdMixBurstTest``)
     - 256 operations taken in 256 cycles (1.0 a cycle)
     - 0.95 operations a cycle
   * - Burst of 128 lookups with every level cold (``ColdPathBurstTest``)
     - 602 cycles (0.213 lookups a cycle), 384 DRAM reads
     - 648 cycles (4.5 a lookup plus 72)
   * - 32 lookups over cold lines
     - 188 cycles, 48 DRAM reads outstanding
     -
   * - 64 cold level-0 lines with 300-cycle DRAM reads
     - 686 cycles, all 48 miss IDs in use
     - all 48 IDs in use
   * - 256-range deallocate at maximum lengths, empty table, no backpressure
     - 538 cycles from job to done
     - 800 cycles
   * - A second such deallocate right behind the first
     - 5,654 cycles from job to done, while the walker frees entries
     -
   * - Write into a pending range with the table full
     - 27 cycles to its answer
     -
   * - Insert into a full table
     - 37 cycles from job to done for a four-range DSM
     -
   * - Firmware ``FLUSH`` of nine entries, controller disabled
     - 616 cycles
     -
   * - Format of a whole namespace of 2\ :sup:`33` + 100 blocks (five
       pieces), from the first format register write to ``DONE`` read
     - 41 cycles
     -
   * - Firmware ``FLUSH`` behind that format and four others
     - 499 cycles
     -

The sustained rate of cold lookups is limited by the 48 miss IDs and park
entries (see Parked operations and misses). A cold lookup takes about 81
cycles from the tracker's input to its answer with 60-cycle DRAM reads. The
bound of 0.25 for random lookups leaves room for the level 1 misses of the
first lookups and for set conflicts. A unit operation holds its place in the
eight-entry unit queue for four cycles, from the cycle after it is taken
until it leaves the table stage, because a squash replays the queue from
its head. Eight entries therefore let the issue stage take one operation a
cycle while the cache takes each one, and reads go on to the back-end
queue while the cold lookups ahead of them are parked in the cache. With four
entries the pipeline took four operations in every five cycles
(``ColdMixBurstTest`` gave 0.803 a cycle). In ``ColdLineBurstTest`` all 48
park entries are in use from the first fill until the last lookup is
parked. Its
lookups share the level 1 and level 2 lines, so they replay in arrival order.
This costs no cycles there, because the 60-cycle reads return in the order they
were issued. With the fills out of order, a lookup would wait for the fills of
every earlier lookup.
The back-to-back deallocate costs about 22 cycles a retired entry, which is
the walker's one step in flight through the three table-pipeline stages for
each of the entry's line operations. While the insert that takes a freed
entry passes the pipeline and has its ``BE_DEALLOC`` accepted, the walker
steps other entries.

The random mixes check every lookup against the model while the walker runs,
then retire the whole table, compare the back end's per-block state with the
model, and, after a drain flush, compare the DRAM bitmap block by block.
``WalkerSmallestFirstTest`` fills the table, enables the walker and checks
that the first entry to leave is the shortest one. ``LineOrderTest`` covers
the cache model's counterexamples, and ``DramEventsTest`` injects read and
write errors and checks the answers, events and error records.
``DramStalePresentedIdTest`` holds ARREADY low at the first line miss after
40 written level-0 lines were pushed out, sends one R beat of zeros with the
ID that AR presents and then accepts the AR. It checks that the beat is
dropped with one pulse, that every lookup matches the model and that no
read is issued on an ID still outstanding, and then that a B response sent
while the only line write waits on AW is dropped as well.
``DramForeignBidTest`` sends a B response with ID 5 and OKAY two cycles
after the data of a line write that DRAM answers after 3,000 cycles. It
checks that the response is dropped with one pulse within two cycles, that
the mark answers only after the write's own B response, and that the line
was written once. ``DramForeignBidRandomTest`` runs random marks of fresh
blocks and lookups with B responses 300 cycles after the data, and while a
write waits for its response, it sends, about once in 25 cycles, a B
response with an ID from 1 to 63 and OKAY, SLVERR or DECERR (544 in its
seed). It checks one pulse within two cycles for each of them, no
``dram_err`` pulse, that no mark answers before the responses of the writes
sent before it, and the DRAM bitmap against the model.
``DramWriteRetryTest`` fails writes of three lines up to four times each
while marks of the same lines queue behind them, with B responses 40 cycles
after the data (in its seed, 10 of the 16 failures had a newer write of the
same line sent behind them), and compares the DRAM bitmap with the model,
before and after a hard reset. ``DramWriteGiveUpTest`` fails every write of
a line that holds a fresh mark, evicts the line and reads it again, and
checks that its written blocks read as written, the records, the events and
the fatal state. It then checks that a landed rewrite ends the refusal,
that a fifth failed line fails every line read, that a hard reset ends the
fatal state, and that a hard reset during the retries loses only that
write.

The format tests take the expected pieces, requests and hint records from the
model's own clipping. ``FormatChecksTest`` covers the register read-back,
every error code, clipping, a five-piece namespace and a ``START`` while
busy. ``FormatUnderTrafficTest`` formats one namespace six times while
lookups, marks and three-range DSM jobs run on another, checks that no format
request falls inside a DSM job, and compares the DRAM bitmap after a flush.
``FormatRaceTest`` sends writes into the range while the format starts (in
its seed, 64 writes reached the stream after the deallocate and 56 before
it) and checks every block against the back end's per-block state.
``FormatHardResetTest`` resets in mid-format and repeats the format.
``DeallocHeldWalkerTest`` holds the back end's ready low behind a
deallocate of a range with a partial level-0 line at each end and a whole
level-3 bit, checks for 600 cycles that no bitmap write reaches DRAM and
that a firmware ``FLUSH`` stays busy while lookups are answered, and then
checks that the walker and the flush finish once the request is taken.
``DeallocSlowPairTest`` fills the table with one 256-range deallocate and
sends a second while the back end holds its ready low for 3,000 cycles and
then takes one ``BE_DEALLOC`` every 40 cycles. It checks that walker clears
go on while a deallocate waits at the back-end port (20 of 25 in the hold in
its seed), and it checks every walker clear that leaves the table stage
against the ranges whose ``BE_DEALLOC`` the back end has taken.
``DeallocHeldSplitTest`` holds the back end behind a deallocate of 3,000
blocks and splits it with a write, beside an accepted range of 600 blocks.
The accepted range must retire while no walker clear touches the held range,
and both parts retire once the deallocate is taken.

Not run: coverage and synthesis timing at 575 MHz.
