Host DMA engine
===============

The host DMA engine (``bnv_host_dma``) is the only master on the host AXI4
bus. It reads SQEs for the arbiter and PRP and SGL lists for the walker,
places host data into slots for write-type units, writes slot data to the
host for read-type units, and carries the completion engine's CQE and MSI-X
writes. It has three parts:

* the read side (``bnv_dma_rd``), which issues host reads on 128 tags and
  routes every returned beat by the kind of its tag;
* the placement side (``bnv_dma_place``), which turns host-to-slot segments
  into reads and writes the returned bytes into the slot, with its merge
  entries (``bnv_dma_merge``) and its unit accounting (``bnv_dma_units``) in
  modules of their own;
* the park (``bnv_dma_park``), which holds slot-to-host segments until their
  slot has data;
* the write side (``bnv_dma_wr``), which keeps one ordered queue of released
  slot-to-host segments and posted writes.

The engine owns no registers.

Host reads
----------

Every read uses ``ARID`` equal to its tag (0 to 127), ``ARBURST`` INCR and
``ARSIZE`` 5. ``ARADDR`` is the first byte aligned down to 32 bytes, and
bytes outside the request are discarded. A burst is at most 16 beats and
never crosses a 4 KiB boundary. A read is issued only when the space for all
its beats is reserved, so ``rready`` is high whenever ``rst_n`` is high.
Returns may come in any order across IDs and interleaved beat by beat, and
must be in order within an ID.

Three sources share the AR channel in round robin, one read per cycle at
most.

.. list-table::
   :header-rows: 1

   * - Source
     - Return space
     - Reads outstanding
   * - Fetch client
     - Fetch store of 32 entries of 16 beats
     - Up to 32, one an entry
   * - List client
     - Reorder buffer of 256 beats
     - Up to 16
   * - Placement
     - Landing queue of 512 beats
     - Limited by the 128 tags and the landing space

Fetch and list reads
--------------------

A client request is an address and a length of 1 to 512 bytes that must not
cross a 4 KiB boundary. The engine takes one request at a time per client.
When the request starts in the middle of a 32-byte word and is long enough to
need 17 beats, it is issued as two reads, so that no burst is longer than
16 beats. The list client's beats are delivered in request order, starting
with the beat that holds the first byte, with ``last`` on the final beat. A
read is delivered only once all its beats have arrived. If any beat of a read
returns SLVERR or DECERR, ``err`` is set on every beat of that read.

A fetch request is 64-byte aligned and names an entry of the fetch store on
``i_fetch_rd_entry``, which the arbiter keeps free until the read has been
delivered. The read is delivered whole with the entry on every beat, once all
its beats are in and the entry's bit of ``i_fetch_hold`` is low. Reads ready
together leave in turn, starting after the entry delivered last.

Placement of host data
----------------------

A segment with ``c2h`` clear copies host bytes ``[addr, addr+len)`` into slot
bytes ``[slot_off, slot_off+len)``. The segment is split into reads so that
every read after the first starts on a 32-byte slot word and no burst is
longer than 16 beats (reads of 512 bytes, or 480 bytes when the host address
is not 32-byte aligned). Each returned beat is rotated into slot alignment
and joined with the previous beat of the same read, so every slot word that
the segment covers entirely is written once, whole, as soon as its bytes are
in.

A word that the segment covers only in part (its first or last word) is
assembled in a merge entry. The entry is taken when the segment is accepted,
or shared when an earlier segment of the unit already opened the same word.
The word is written to the slot when all 32 bytes have arrived. When the
last segment of the unit (the one with ``last`` set) and every read of the
unit have been placed, every merge entry still open for the slot is written
with zeros in the bytes that no segment covered. Then ``o_placed`` reports
the slot, the command tag of the unit's segments and ``err``, which is set if
any read of the unit returned an error. ``o_placed`` follows the last slot
write of the unit, and every slot write is in the RAM once the buffer has
accepted it.

Placement takes one returned beat a cycle. A beat is rotated into slot
alignment and becomes one slot word, or two for the last beat of a read
whose tail word it also closes. Each word then spends two cycles in the
merge block. In the first, its entry is found by slot and word among the 16
entries and the entry's data is read from a 16 x 256 RAM. In the second, the
bytes are joined, and either the whole word goes to the write queue or the
entry is written back. A word that reads an entry in the cycle in which the
word ahead of it writes that entry takes the data from a register, because
the RAM returns the old word. The open words of a finished unit pass
through the same two stages, one a cycle, followed by the unit's marker.
The reads in flight are counted per slot, and a flag per slot that is set
while the count is zero finds the finished units without comparing the
counts.

Words of the slot that no segment touches are not written. A host-to-slot
segment with ``bucket`` set reads nothing and writes nothing, but its
``last`` flag still ends the unit.

The following rules apply to the segments of a unit:

* the segments cover every byte that the unit needs exactly once;
* no segment crosses a 4 KiB host page;
* the segments of one unit arrive together, not interleaved with those of
  another unit;
* no more than 16 partly covered words are open at once over all units in
  flight. A segment that needs a merge entry waits until one is free.

Merge entries cannot deadlock, because an entry is reserved when its segment
is accepted, before any read of the segment is issued, and the segments of a
unit arrive together. Every unit other than the one whose segment is waiting
has all its segments accepted, so its reads are issued, return and close its
entries, or its last placement writes them out with zeros. The waiting unit
itself holds at most two entries that wait for its own later segments (the
open data word at a page boundary and the open metadata word of an
extended-LBA unit), so it never needs all 16 at once. The landing queue and
the read tags are released as beats are placed, and placement never waits for
a merge entry.

Writes to the host
------------------

A slot-to-host segment (``c2h`` set) is first parked by its slot. The
scheduler pulses ``i_avail`` with the slot when the slot's first back-end or
fill beat is taken, and from then on the slot's parked segments, and any that
arrive later, are released to the write queue in arrival order. Slots are
released in the order of their ``i_avail`` pulses, so a unit still waiting for
the back end never holds up another unit's data or a posted write. The park
holds 256 segments. When it is full, ``o_seg_ready`` stays low until a
released segment frees an entry.

``i_cancel`` marks the slot's unit as cancelled. Its segments that are parked
or arrive later are released with ``bucket`` forced, so they write nothing
and the one with ``last`` still reports the unit on ``o_sent``. Segments
already released are written as usual. ``o_sent`` of a cancelled unit therefore
follows every W beat that read its slot. ``i_free`` clears the slot's avail and
cancel state, and must not be pulsed while the slot still has parked
segments, except during stop.

Released segments and posted writes enter one ordered queue, and every write
is issued on ``AWID`` 0 in the order in which it was accepted. When a segment and a posted write are offered in the same cycle,
the posted write is taken first. A read needs two posted writes (its CQE and
its message) for each segment, so taking the two in turn would let
completions fall behind the data. Writes of different sources interleave
only between bursts. The queue holds up to two released segments and four
posted writes, so that the CQEs and messages of a stream of reads keep pace
with its data instead of collecting behind it.

A segment is written in INCR bursts that end at every 512-byte host boundary,
so no burst crosses 4 KiB. The first burst starts at the segment's exact
address. ``WSTRB`` covers only the bytes of the segment, so the first and
last beats can be partial. The slot words are read through the buffer's
host read port, which holds a request until the back end has written the
word, so data can stream to the host as the back end delivers it. A segment
with ``bucket`` set writes nothing. ``o_sent`` reports the slot and command
tag once every W beat of the unit's segments, up to the one with ``last``
set, has been accepted on the W channel. Its ``err`` is always zero.

A posted write is one beat. A CQE writes the 16 bytes of ``data[127:0]`` and
an MSI-X message (``msix`` set) writes the 4 bytes of ``data[31:0]``, at
``addr`` with the matching strobes. ``index`` carries the CQ number of a CQE
or the vector of a message. It is not written to the host and only names
the write in an error report.

Responses and errors
--------------------

Every burst accepted on AW is counted until its B response, up to 1,023
bursts. Because every burst uses ``AWID`` 0, the B responses return in AW
order, so a write table of 1,024 entries, written at each AW handshake and
read at each B response, keeps the kind and source of every outstanding
burst with no search. An entry is written in the cycle of its AW and read
in the cycle of its B, which comes at least one cycle later.

.. list-table:: Write table entry (``hwr_id_t``)
   :header-rows: 1

   * - Burst
     - ``kind``
     - ``info`` (59 bits)
   * - Data
     - ``HWR_DATA`` (1)
     - ``AWADDR`` bits 63:5
   * - CQE
     - ``HWR_CQE`` (2)
     - CQ number (``index``) in 31:24, CQE bits 87:80 (SQID) in 23:16, CQE
       bits 111:96 (CID) in 15:0
   * - MSI-X message
     - ``HWR_MSIX`` (3)
     - Vector (``index``) in 31:24, FFh in 23:16, FFFFh in 15:0

A B response with SLVERR or DECERR pulses ``o_evt.host_wr_err`` one cycle
later, with the entry of its burst on ``o_wr_err_id`` in the same cycle.
``o_wr_err_id`` is valid only in a cycle of that pulse. A B response with
an ID other than 0, or with no burst outstanding, is dropped and pulses
``o_evt.stale_host_rsp``. So is an R beat whose ID is 128 or above or has no
read outstanding. A read is outstanding from its AR handshake to its last
beat, and a burst from its AW handshake to its B response, so a beat with
the ID that AR presents, or loads in that cycle, is stale although its tag
is already taken. An R and a B stale response in the same cycle give one
pulse. ``o_evt.host_fetch_err`` is not driven by the engine, because the
client sees the error on its beats.

Stop, clear and reset
---------------------

While ``i_ctrl.stop`` is high the engine takes no new segment and no new
client request. It still takes posted writes. Work already accepted is
completed: reads are issued and drained, and units are placed. A placement
read issued before stop is written into its slot when it returns, even when
the scheduler has dropped the command. The scheduler keeps such a slot
allocated until ``o_idle`` is high, so the write never reaches a freed slot.

Every slot-to-host segment that leaves the park during stop has ``bucket``
set, as for a cancelled unit. This covers segments that waited at the park's
output when stop rose and the parked segments of a slot that gets
``i_avail`` during stop. Such a segment writes nothing, and the one with
``last`` still reports its unit on ``o_sent``. Only the segments that the
write path had taken before stop are written, at most the one being sent and
the two in its segment queue. Their beats formed during stop carry no byte strobe, because
the slot data may never have been written by the back end (the buffer
releases held slot reads during stop). Each of them is still sent whole, so
every AW issued gets its W beats and its B response.

A segment offered but not taken may be withdrawn while stop is high.
``o_idle`` rises when no AXI transaction is outstanding and nothing is
queued. Merge entries of a unit whose segments stopped arriving and parked
segments of slots without data do not hold ``o_idle`` low during stop, and
``i_ctrl.clear`` drops them together with the unit state of every slot.

A hard reset returns every queue, tag and count to its reset state. No port
accepts a transfer while ``rst_n`` is low, including R and B, and a transfer
offered in the first cycle after reset is taken as usual. The host side must
be reset together with the engine, because a response to a read issued
before the reset would be taken for the new read of the same tag.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two reads of one unit fill one slot word (a page boundary inside a
       word, or an extended-LBA metadata word)
     - The word is assembled in a merge entry and written once, whole,
       whichever read returns first.
   * - Placement write and a back-end write to the same RAM
     - The buffer arbitrates. Both words are written.
   * - Segment and posted write offered in the same cycle
     - The posted write is taken first. The host sees them in acceptance
       order.
   * - A posted write accepted after a released segment
     - Its AW and W follow every beat of the segment.
   * - A posted write and a parked segment
     - The posted write does not wait. The segment's bursts follow it when
       they are released later.
   * - ``i_avail`` for two slots
     - Their units are written in pulse order, whatever order their segments
       arrived in.
   * - ``i_cancel`` and ``i_avail`` for one slot, in either order
     - Segments released before the cancel are written. Later ones write
       nothing. The unit reports ``o_sent`` once.
   * - ``i_cancel`` for a slot whose unit has all its segments released
     - No effect. ``o_sent`` follows the last W beat as usual.
   * - Fetch and list reads
     - Independent. List reads leave in request order, fetch reads in any
       order that ``i_fetch_hold`` allows.
   * - R beats of different tags
     - Any order and any interleaving is accepted.

Size parameters
---------------

The engine can be built smaller for a reduced-size layout. Every port keeps
its full width at every size, so the top's wiring does not change.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Sizes
   * - ``SLOTS``
     - 128 (``NUM_SLOTS``)
     - The per-slot flags, lists and queues of the park and the per-slot
       read counts of the unit accounting
   * - ``RD_TAGS``
     - 128 (``HOST_RD_TAGS``)
     - The read tags, with their state, context and carry words, and the
       width of a read count per slot
   * - ``PARK_ENTRIES``
     - 256
     - The park's entry store, its next pointers and its free list

A slot number on ``i_seg``, ``i_avail_slot``, ``i_cancel_slot`` and
``i_free_slot`` must be below ``SLOTS``, which assertions check, and the
upper bits of a larger number are ignored. Reads use the tags below
``RD_TAGS`` only, and an R beat with a higher ``RID`` is a stale response.
``RD_TAGS`` must be a power of two from 2 to 128 and ``PARK_ENTRIES`` a
power of two, and other values stop the elaboration. Any park size works,
because every parked unit has its back-end request queued already, so the
park always drains. Fewer tags lower the host read rate.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port group
     - Type
     - Use
   * - ``*_host_aw*``, ``*_host_w*``, ``*_host_b*``, ``*_host_ar*``, ``*_host_r*``
     - AXI4 master, 256-bit data, 64-bit address
     - Host memory through the PCIe bridge
   * - ``fetch_rd``, ``fetch_beat``
     - ``host_rd_req_t``, ``host_rd_beat_t``
     - SQE reads for the arbiter, with ``i_fetch_rd_entry``,
       ``i_fetch_hold`` and ``o_fetch_beat_entry``
   * - ``list_rd``, ``list_beat``
     - ``host_rd_req_t``, ``host_rd_beat_t``
     - List reads for the walker
   * - ``seg``
     - ``seg_t``
     - Segments from the walker
   * - ``placed``, ``sent``
     - ``xfer_evt_t``
     - Unit events to the scheduler
   * - ``i_avail_valid``, ``i_avail_slot``
     - pulse, slot number
     - The slot's first back-end or fill beat was taken
   * - ``i_cancel_valid``, ``i_cancel_slot``
     - pulse, slot number
     - Drop the slot's unreleased segments (watchdog timeout)
   * - ``i_free_valid``, ``i_free_slot``
     - pulse, slot number
     - The scheduler freed the slot
   * - ``cplwr``
     - ``cpl_wr_t``
     - CQE and MSI-X writes from the completion engine
   * - ``bwr``
     - ``buf_wr_t``
     - Slot writes, to the buffer's ``hwr`` port
   * - ``brd``
     - ``buf_rd_t`` and read data
     - Slot reads, to the buffer's ``hrd`` port
   * - ``o_evt``, ``o_idle``
     - ``exc_evt_t``, level
     - Stale responses, write errors, idle
   * - ``o_wr_err_id``
     - ``hwr_id_t``
     - Kind and source of the burst whose error ``o_evt.host_wr_err``
       reports

Performance
-----------

Each direction sustains one 256-bit beat per cycle. On the write side the
slot reader and the beat sequencer each take the next segment or posted
write in the cycle in which the one ahead ends, so units and posted writes
follow each other on the W channel with no idle cycle, apart from two cases:

* The buffer holds the first read of a new slot for one cycle while it looks
  up the slot's count (Data buffer manager, Cut-through of host reads). The
  W channel loses that cycle only when no posted write since the previous
  new slot has let the reader get ahead, as in a stream of data alone.
* A segment whose first beat takes two slot words, because its host offset
  within the beat is below its slot offset, costs one cycle, since the
  sequencer takes one slot word a cycle. The second page of a 4 KiB read
  whose buffer is not 32-byte aligned is such a segment.

A 4 KiB read whose host buffer is not 32-byte aligned spans 129 W beats.
The testbench measures both directions with a 400-cycle host and no
back-pressure.

.. list-table:: Measured by ``ThroughputTest``, ``C2hDataOrderRateTest`` and ``C2hBackToBackRateTest`` with seed 1
   :header-rows: 1

   * - Case
     - Result
   * - 48 aligned 4 KiB units, host to slot
     - 6,144 beats placed in 6,201 cycles (0.991 beats per cycle)
   * - 48 aligned 4 KiB units, slot to host
     - 6,144 W beats in 6,191 cycles (0.992 beats per cycle)
   * - 64 unaligned 4 KiB units landed, released in random order, CQE and
       message after each
     - W channel busy 0.993 of 8,444 cycles (bound 0.95)
   * - 64 unaligned 4 KiB units streamed by the back end in random order,
       cut-through
     - W channel busy 0.993 of 8,428 cycles, back-end stream 1.000 beats
       per cycle (bound 0.95 of the stream)
   * - 48 aligned 4 KiB units landed and released one a cycle
     - 6,144 W beats in 6,191 cycles, 47 idle, one at each new slot
   * - The same with a CQE and message after each unit's ``o_sent``
     - 6,232 W beats up to the last data beat in 6,235 cycles, 3 idle, at
       new slots before the first posted write
   * - The same with host buffers at byte offset 100
     - 6,284 W beats up to the last data beat in 6,332 cycles, 48 idle, one
       at each second-page segment

Verification
------------

The engine's own testbench is in ``dv/unit/dma``. It is built from pyuvm
classes: each test is a ``uvm_test`` that places its seed and host model
settings in ``ConfigDB``, and a ``uvm_env`` builds the cycle agents from them.
A small wrapper
(``tb_dma.sv``) connects the engine to the data buffer, and a Python AXI
slave stands for host memory, with random latency, R beats reordered and
interleaved across IDs, random back-pressure on every channel and error and
stale-response injection. Expected slot and host contents come from a Python
model of the segments. Every test runs with assertions on, flops without reset
starting from random values, and a fixed seed (``BNV_SEED``, default 1).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``FetchInOrderTest``
     - 120 SQE-like fetches and 60 list reads, including unaligned 512-byte
       list reads that need two bursts, return in order with correct data.
       The testbench holds every fetch entry but the oldest, as one SQ
       would.
   * - ``H2cPlacementTest``
     - 36 units of PRP-like pieces with offsets that are not multiples of
       32 and page boundaries inside slot words, extended-LBA pieces of 512
       and 8 bytes, and random SGL-like pieces, placed beside back-end writes
       to the other slot of each RAM. Each unit is read back as soon as
       ``o_placed`` reports it
   * - ``ExtLbaPageInWordTest``
     - Two extended-LBA blocks of 4,096 + 8 bytes from consecutive pages,
       so that a page boundary falls inside slot word 127 of the second unit
   * - ``H2cBucketLastTest``
     - A host-to-slot unit whose last segment is a bit bucket is placed
       after one read, with the uncovered bytes of its last word zero
   * - ``C2hAndPostedTest``
     - Slot-to-host segments with partial strobes and bit buckets, slots
       written by the back end after the segments arrive, posted writes
       interleaved, burst order against acceptance order, no stray byte
   * - ``ErrorsTest``
     - Read error on a fetch and on a placement read, B errors on a CQE, an
       MSI-X message and the second data burst of a segment, each after a
       write that succeeds, with the kind and source of each error compared
       with the write the test failed
   * - ``StaleResponseTest``
     - R and B responses with nothing outstanding are dropped and reported
   * - ``StalePresentedTagTest``
     - A stale R beat with the tag of a fetch or list read while its AR
       waits, and one in the cycle of its handshake, with other reads in
       flight. Stale beats on the next tag in every cycle from before its
       read is issued until its AR is presented, and a B response while the
       only write waits on AW. Each is dropped with one pulse, and every
       read and write is intact
   * - ``ResetMidTrafficTest``
     - Hard reset with reads, placement and writes in flight, no ready
       during reset, a fetch taken in the first cycle after
   * - ``StopDrainTest``
     - Stop in mid-traffic, drain to idle, clear of a half-sent unit and
       placement afterwards
   * - ``StopParkTest``
     - Stop while the host holds W after a unit's first AW. Segments waiting
       at the park's output and parked segments released during stop leave
       as bit buckets with no AW or W beat, the segments already in the
       write queue are sent whole, every unit with its last segment released
       reports ``o_sent``, and idle follows with a unit without data still
       parked
   * - ``ThroughputTest``
     - The performance figures above
   * - ``C2hDataOrderRateTest``
     - Units whose data becomes ready in random order, the oldest last, are
       written in data order with a CQE and message after each unit's
       ``o_sent``. No data burst follows its unit's CQE, and the W channel
       use meets the bounds above
   * - ``C2hBackToBackRateTest``
     - Landed units released one a cycle, aligned without posted writes,
       and aligned and unaligned with a CQE and message after each unit's
       ``o_sent``, are written in release order with no data burst after
       its unit's CQE. Between the first W beat and the last data beat the
       W channel is idle only in the cycles that the two cases above allow
   * - ``CancelFenceTest``
     - A cancel while the host holds W reports ``o_sent`` only after the
       last W beat. Cancelled parked units and units cancelled before their
       segments arrive write nothing. A freed and reused slot waits for its
       own ``i_avail``
   * - ``ParkFullTest``
     - 100 units of five or six segments with no slot data fill the park's
       256 entries, the rest wait at the input, and every unit is written
       once its data arrives in random order
   * - ``ParkRaceTest``
     - Avail pulses for three slots in consecutive cycles, at twelve offsets
       from two back-to-back segments of the middle slot. Wherever the middle
       slot's first segment was taken by the cycle of its pulse, the units
       are sent in pulse order
   * - ``MergeStressTest``
     - 192 unaligned PRP and extended-LBA units in rounds of 64 with short
       fetch and list reads beside them, reads returned in random order after
       400 to 800 cycles, every unit placed and checked. At least 112 reads
       must be outstanding at once (123 with seed 1). The 512-beat landing
       queue holds the placement reads, so all 128 tags are in use only when
       placement reads average six beats or fewer

Run it from the repository root with
``PATH=/opt/bnv-venv/bin:$PATH python -m pytest dv/unit/dma/test_dma.py``.
It builds with Verilator into ``build/dma``. ``BNV_TESTCASE`` selects one
test by its class name (for example ``CancelFenceTest``).
