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
  into reads and writes the returned bytes into the slot;
* the write side (``bnv_dma_wr``), which keeps one ordered queue of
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
     - Reorder buffer of 512 beats
     - Up to 32 (32 reads of 512 bytes)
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
16 beats. The returned beats are delivered on the client's beat stream in
request order, starting with the beat that holds the first byte, with
``last`` on the final beat. A read is delivered only once all its beats have
arrived. If any beat of a read returns SLVERR or DECERR, ``err`` is set on
every beat of that read.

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

Writes to the host
------------------

Slot-to-host segments (``c2h`` set) and posted writes enter one ordered
queue, and every write is issued on ``AWID`` 0 in the order in which it was
accepted. When a segment and a posted write are offered in the same cycle,
the posted write is taken first. A read needs two posted writes (its CQE and
its message) for each segment, so taking the two in turn would let
completions fall behind the data. Writes of different sources interleave
only between bursts.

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
``addr`` with the matching strobes.

Responses and errors
--------------------

Every burst accepted on AW is counted until its B response. A B response
with SLVERR or DECERR pulses ``o_evt.host_wr_err``. A B response with an ID
other than 0, or with no burst outstanding, is dropped and pulses
``o_evt.stale_host_rsp``. So is an R beat whose ID is 128 or above or has no
read outstanding. An R and a B stale response in the same cycle give one
pulse. ``o_evt.host_fetch_err`` is not driven by the engine, because the
client sees the error on its beats.

Stop, clear and reset
---------------------

While ``i_ctrl.stop`` is high the engine takes no new segment and no new
client request. It still takes posted writes. Work already accepted is
completed: reads are issued and drained, units are placed and segments are
written. A slot-to-host beat formed during stop carries no byte strobe,
because its slot data may never have been written by the back end (the
buffer releases held slot reads during stop). The burst is still sent, so
every AW issued gets its W beats and its B response. A segment offered but
not taken may be withdrawn while stop is high. ``o_idle`` rises when no AXI
transaction is outstanding and nothing is queued. Merge entries of a unit whose segments stopped arriving do not
hold ``o_idle`` low, and ``i_ctrl.clear`` drops them together with the unit
state of every slot.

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
   * - A posted write accepted after a segment
     - Its AW and W follow every beat of the segment.
   * - Fetch and list reads
     - Independent. Each stream is in its own request order.
   * - R beats of different tags
     - Any order and any interleaving is accepted.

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
     - SQE reads for the arbiter
   * - ``list_rd``, ``list_beat``
     - ``host_rd_req_t``, ``host_rd_beat_t``
     - List reads for the walker
   * - ``seg``
     - ``seg_t``
     - Segments from the walker
   * - ``placed``, ``sent``
     - ``xfer_evt_t``
     - Unit events to the scheduler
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

Performance
-----------

Each direction sustains one 256-bit beat per cycle. A segment costs one
idle cycle when it is loaded, and a read whose slot and host offsets differ
costs one more cycle to write its tail word. The testbench measures both
directions with a 400-cycle host and no back-pressure.

.. list-table:: Measured with seed 1
   :header-rows: 1

   * - Case
     - Result
   * - 48 aligned 4 KiB units, host to slot
     - 6,144 beats placed in 6,200 cycles (0.99 beats per cycle)
   * - 48 aligned 4 KiB units, slot to host
     - 6,144 W beats in 6,191 cycles (0.99 beats per cycle)

Verification
------------

The engine's own testbench is in ``dv/unit/dma``. A small wrapper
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
   * - ``test_fetch_in_order``
     - 120 SQE-like fetches and 60 list reads, including unaligned 512-byte
       list reads that need two bursts, return in order with correct data
   * - ``test_h2c_placement``
     - 36 units of PRP-like pieces with offsets that are not multiples of
       32 and page boundaries inside slot words, extended-LBA pieces of 512
       and 8 bytes, and random SGL-like pieces, placed beside back-end writes
       to the other slot of each RAM. Each unit is read back as soon as
       ``o_placed`` reports it
   * - ``test_ext_lba_page_in_word``
     - Two extended-LBA blocks of 4,096 + 8 bytes from consecutive pages,
       so that a page boundary falls inside slot word 127 of the second unit
   * - ``test_h2c_bucket_last``
     - A host-to-slot unit whose last segment is a bit bucket is placed
       after one read, with the uncovered bytes of its last word zero
   * - ``test_c2h_and_posted``
     - Slot-to-host segments with partial strobes and bit buckets, slots
       written by the back end after the segments arrive, posted writes
       interleaved, burst order against acceptance order, no stray byte
   * - ``test_errors``
     - Read error on a fetch and on a placement read, B error on a posted
       write
   * - ``test_stale_response``
     - R and B responses with nothing outstanding are dropped and reported
   * - ``test_reset_mid_traffic``
     - Hard reset with reads, placement and writes in flight, no ready
       during reset, a fetch taken in the first cycle after
   * - ``test_stop_drain``
     - Stop in mid-traffic, drain to idle, clear of a half-sent unit and
       placement afterwards
   * - ``test_throughput``
     - The performance figures above

Run it from the repository root with
``PATH=/opt/bnv-venv/bin:$PATH python -m pytest dv/unit/dma/test_dma.py``.
It builds with Verilator into ``build/dma``. ``BNV_TESTCASE`` selects one
test.
