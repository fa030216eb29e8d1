PRP and SGL walker
==================

The walker (``bnv_walker``) turns each unit transfer request from the
back-end scheduler into the DMA segments that move the unit between host
memory and its slot. It keeps one walk state per tag in a 4,096-entry RAM,
written at dispatch and updated as the command's PRP list or SGL is
followed.

Units are walked in ``LANES`` lanes (eight by default). A dispatcher takes
each unit request and sends it to the lane that already holds its command,
or loads the command's walk state from the RAM into a free lane. A lane
keeps the walk state in registers while it holds the command and writes it
back to the RAM when its front end has no unit left. A unit that waits for a
host read stays parked in its lane, and the other lanes go on with other
commands, so list and descriptor reads of up to eight commands overlap.

A lane has three stages. The front end computes where the unit lies in the
command's host buffer and issues the PRP list read that the unit needs. An
eight-entry unit queue lets the front end run ahead of the returns, so one
lane can have list reads of up to eight units outstanding. The resolver
takes the returned entries or SGL descriptors and writes the unit's host
extents into the lane's 32-entry extent FIFO. One segmenter, shared by the
lanes, takes units in the order in which they were accepted and cuts their
extents into segments. A PRP unit is resolved whole before the segmenter
starts it. A walked SGL unit streams: the segmenter starts it as soon as it
is at the head and sends each extent as the resolver produces it, so a unit
can use any number of descriptors (see SGL).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``SGL_EN``
     - 1
     - SGL support. When clear, every command is walked as PRPs.
   * - ``LANES``
     - 8
     - Number of lanes, a power of two
   * - ``TAGS``
     - 4,096
     - Number of tags, a power of two. Every tag on ``ctx`` and ``xfer``
       must be below it.
   * - ``EXT_DEPTH``
     - 32
     - Entries of each lane's extent FIFO, at least 3
   * - ``UNIT_DEPTH``
     - 8
     - Entries of each lane's unit queue and of its queue of resolved units

The defaults are the product's sizes. The smaller sizes serve the
reduced-size layout. They change how many commands and units the walker
holds at once, not the segments or errors of any unit. With one lane, a unit
of another command waits until the lane has written back the command that it
holds.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_ctrl``
     - ``ctrl_t``
     - Only ``stop`` and ``clear`` are used
   * - ``i_ctx_*``, ``o_ctx_ready``
     - ``walk_ctx_t`` stream in
     - Walk context of one command, written once by the command table when
       it validates the command
   * - ``i_xfer_*``, ``o_xfer_ready``
     - ``xfer_req_t`` stream in
     - One unit: tag, slot, direction, first block and block count
   * - ``o_seg_*``, ``i_seg_ready``
     - ``seg_t`` stream out
     - Segments of a unit, the final one with ``last`` set
   * - ``o_xerr_*``, ``i_xerr_ready``
     - ``xfer_err_t`` stream out
     - Error of a failed unit (tag, slot, status), followed by the unit's
       closing segment (see Errors)
   * - ``o_list_rd_*``, ``i_list_rd_ready``
     - ``host_rd_req_t`` stream out
     - PRP list and SGL descriptor reads
   * - ``i_list_beat_*``, ``o_list_beat_ready``
     - ``host_rd_beat_t`` stream in
     - Read data in request order, 32-byte aligned beats, ``last`` on the
       final beat of a read and ``err`` on every beat of a failed read
   * - ``o_idle``
     - level
     - No unit in progress and no list read outstanding

``o_ctx_ready``, ``o_xfer_ready`` and ``o_list_beat_ready`` are low while
``rst_n`` is low. All three can be high in the first cycle after reset.
``o_ctx_ready`` is also low in every cycle in which a lane writes a
command's walk state back to the RAM. ``o_xfer_ready`` is high every other
cycle at most, also during stop, and stays low while the held request waits
for a lane or for room in its lane. The walker has no registers on the
configuration bus.

Data space and slot layout
--------------------------

The walker sees a command's host buffer as one data space that the PRP
entries or SGL data blocks map to host addresses. Block *k* of the command
starts at data offset *k* × *S*, where *S* is the host stride.

.. list-table::
   :header-rows: 1

   * - Block size
     - ``host_meta`` and ``ext_lba``
     - Stride *S*
   * - 512
     - not both set
     - 512
   * - 512
     - both set
     - 520
   * - 4096
     - not both set
     - 4096
   * - 4096
     - both set
     - 4104

A unit covers ``nblocks`` blocks from ``first_block``. Block *i* of the
unit goes to slot bytes *i* × *B* (*B* is 512 or 4096), and its 8 metadata
bytes go to slot byte 4096 + 8 *i*. With extended LBAs the metadata follows
each block's data in the data space. With ``host_meta`` set and
``ext_lba`` clear, the metadata of block *k* is at MPTR + 8 *k*, contiguous,
and the walker adds its segments after the data segments. A Dataset
Management command (``dsm`` set) has one unit of (``dsm_nr`` + 1) × 16 bytes
placed at slot byte 0, with no metadata.

Segments
--------

A unit's segments come out together and in data space order, followed by
its separate metadata segments. A new segment starts at each of these
points:

- a PRP entry or SGL descriptor boundary,
- the boundary between a block's data and its metadata (extended LBAs),
- a 4 KiB host page boundary.

Two pieces are never merged, even when they happen to be contiguous in both
the host and the slot. A bit bucket gives segments with ``bucket`` set,
which are not split at host pages and whose address has no meaning. Every
segment carries the request's tag, slot and direction.

PRP
---

The PRP1 offset must be a multiple of 4. If the command's data space plus
that offset fits in one page, PRP1 alone covers it. If it fits in two pages,
PRP2 is the second page. Otherwise PRP2 points to a PRP list, which must be
qword aligned. When the entries do not fit in the rest of a list page, the
last qword of that page points to the next list page. Every entry after
PRP1, including each chain pointer, must have a zero page offset.

The walker reads the entries that a unit needs in one read, at most three
entries and a chain pointer in at most 32 bytes, never across a page. The
position of the current list page is kept in the walk state, so units of a
command must arrive in order. When a unit needs entries past a chain
pointer, its lane waits for the pointer to return before it issues the read
of the next list page. During that wait, about one host round trip, the lane
takes no further unit of that command, and the other lanes go on. This
happens once for each 511 entries of a command (about 2 MiB of data).

SGL
---

SGLs are accepted when the ``SGL_EN`` parameter is set and PSDT is 01b. The
walk starts at the descriptor in DPTR. The walker handles these descriptor
types:

.. list-table::
   :header-rows: 1

   * - Type
     - Handling
   * - 0h Data Block
     - Maps its length of data space to its address. A zero length is
       skipped.
   * - 1h Bit Bucket
     - On reads (``c2h``) maps its length of data space to segments with
       ``bucket`` set. On writes it is an invalid descriptor.
   * - 2h Segment
     - Continues with the list at its address. It must be the last
       descriptor of its list and must not appear in a Last Segment list.
   * - 3h Last Segment
     - As Segment, and the list it points to is the final one.

Data Block and Bit Bucket descriptors have no alignment or granularity
rule. Their address can be any byte and their length any number of bytes,
and a unit can use any number of them, so a 4 KiB unit can be scattered
over as many as 4,096 one-byte data blocks. A Segment or Last Segment
length must be a non-zero multiple of 16 and its address a multiple of 16.
The walker takes the next descriptor only when the unit needs more data
space, so a unit that ends exactly on a descriptor boundary does not take
the next descriptor. The walk state keeps the current descriptor, already
shortened by what earlier units used, so each unit continues where the
previous unit of the command stopped.

Descriptors are read in blocks. A read runs from the next descriptor to be
fetched to the end of its list or to the end of the 512-byte aligned block
that holds it, whichever comes first, so a block read is at most 512 bytes
(32 descriptors) and never crosses a page. Each lane has four block frames
in its own RAM and reads ahead of the walk: whenever a frame is free and the
list has descriptors left, the lane reads the next block, so it reads
blocks *n* + 1 to *n* + 3 while the walk takes descriptors from block *n*.
When the read that ends a list returns without ``err`` and the list's last
descriptor is a valid Segment or Last Segment descriptor, the lane goes on
with the list it points to without waiting for the walk. A lane reads ahead only while it walks an SGL unit or holds a later unit of
the same command. Beats of block reads are always taken, and the frames
keep their descriptors for later units of the same command.

Each descriptor block is read once while its command holds the lane. A
lane that is given to another command drops its frames and discards the
beats of block reads still outstanding, and the command's next unit reads
again from its first descriptor not yet used. Each lane change therefore
costs at most the rest of the block in use and the blocks read ahead
during the last unit (up to four reads). A block read ahead that fails and
is dropped in this way is read again by the unit that needs it, so with a
host error that does not repeat, such a command can end with Data Transfer
Error or succeed.

When the current descriptor is a Data Block, or a Bit Bucket on a read, and
covers the whole unit, the front end maps the unit itself and goes on to
the next request at once. Any other SGL unit is walked by the resolver,
which reads the blocks it needs. The lane takes no further unit until such
a unit is walked, because the next unit starts where this one ends.

A walked unit writes one extent for each data block or bit bucket that it
uses, as it takes each descriptor, and its separate metadata extent last.
The unit waits only when its extent FIFO is full or its next descriptor has
not arrived, and nothing of it is walked or read twice. A walk that meets
more than 1,024 descriptors in a row that map no data (Segment and Last
Segment descriptors and zero-length data blocks or bit buckets) fails with
Invalid SGL Descriptor, so a list that loops onto itself ends the unit. The
descriptor in DPTR counts.
Metadata with an SGL uses MPTR as a contiguous pointer, as with PRPs.

Errors
------

A unit that fails is answered with one ``xfer_err_t``, followed by one
closing segment with ``bucket`` and ``last`` set, ``len`` 1, ``slot_off``
0 and address 0, which moves no data and ends the unit at the DMA engine.
A PRP unit and an SGL unit that fails before its first extent send no other
segment. A walked SGL unit that fails part way has already sent the
segments of the extents before the failing point, in order and complete,
and they precede its ``xfer_err_t``. The error is presented only after the
last of them has been taken, and the closing segment only after the error
has been taken.

A unit's status is final when its ``last`` segment is taken with no
``xfer_err_t`` before it (success), or when its ``xfer_err_t`` is taken.
Before then, a consumer may move the data of the unit's segments as they
come, as the DMA engine does, but it must not treat any of it as the
unit's result. Data moved for a unit that ends with an error is not valid,
and the slot must not be released before the DMA engine reports the unit
that the closing segment ends.

Once a walked SGL unit fails, or a PRP list read that carries a chain
pointer fails, the command's walk state keeps the failure, so any later
unit of the command is answered at once with the same status and its
closing segment, without a host read. A chain pointer or Segment
descriptor from a failed read is never followed. Units of the command before
the failing one are unaffected. No read is issued again after an error.

.. list-table::
   :header-rows: 1

   * - Condition
     - Status
   * - PSDT 10b or 11b with ``SGL_EN`` set
     - Invalid Field (02h)
   * - PRP1 offset not a multiple of 4
     - Invalid PRP Offset (13h)
   * - PRP2 not qword aligned when the unit needs list entries
     - Invalid PRP Offset (13h)
   * - PRP2 page, list entry or chain pointer used by the unit with a
       non-zero page offset
     - Invalid PRP Offset (13h)
   * - A PRP list read issued for the unit returned ``err``, or an earlier
       unit of the command failed on the read of a chain pointer
     - Data Transfer Error (04h)
   * - The unit needs a descriptor from a block whose read returned ``err``
     - Data Transfer Error (04h)
   * - Bit bucket on a write, bad Segment or Last Segment descriptor, more
       than 1,024 descriptors in a row that map no data
     - Invalid SGL Descriptor (0Dh)
   * - SGL data blocks end before the unit
     - Data SGL Length Invalid (0Fh)
   * - Any other descriptor type
     - SGL Descriptor Type Invalid (11h)

A read error takes priority over an offset error of the same unit. For an
SGL the first error met along the walk is reported. A block that fails is
reported by the first unit that needs one of its descriptors, and a block
read ahead that no unit needs fails nothing. Because blocks end on
512-byte aligned boundaries, the unit that needs a descriptor of a failed
block is the same whatever the lane does between units.

Ordering
--------

Units are answered in the order they were accepted, whatever their
commands. A context written in the same cycle as a unit request for the
same tag is seen by that request. A context must not be rewritten while
its command still has units in the walker. A new context for a tag that a
lane still holds replaces the lane's copy, which is then never written
back.

List reads of different lanes are issued in any order, at most 32 at once
(the list client's reads in the DMA engine). Their returns must come back
in request order, as the DMA engine delivers them, and the walker routes
each read's beats to the lane that issued it. A lane never holds the beat
stream waiting for room. A lane pushes a PRP unit only when its extent FIFO
has room for every extent the unit can produce, besides the separate
metadata extent that a walked SGL unit ahead of it has still to write. The
beats of a descriptor block read go into a frame that was free when the
read was issued.

Throughput
----------

A lane's front end takes about eight cycles for each unit. The segmenter
sends one segment per cycle and takes the next extent in the cycle that the
last segment of the current one is sent. A walked SGL unit takes two cycles
for each data descriptor in its lane.
The unit testbench measures the rate with a host that answers every list
read after exactly 400 cycles and with no backpressure.

.. list-table::
   :header-rows: 1

   * - Case
     - Measured
   * - One PRP-list command of 64 units of 4 KiB (``list_read_overlap``)
     - 3,356 cycles, 52.4 cycles per unit (78 bytes per cycle)
   * - Two PRP-list commands and one single-Data-Block SGL command, six
       units of 4 KiB each, interleaved (``sgl_data_block_no_stall``)
     - 471 cycles for the 18 units
   * - Eight PRP-list and eight SGL commands of 128 KiB (SGL lists of eight
       4 KiB data blocks), units interleaved (``list_read_rate``)
     - 12,911 cycles for 512 units, 25.2 cycles per unit (162 bytes per
       cycle), 516 list reads, 29 outstanding at most
   * - Eight read and eight write SGL commands of 32 KiB, each 4 KiB unit
       scattered over 64 data blocks of 64 bytes in lists of 63, units
       interleaved (``sgl_small_descriptor_rate``)
     - 14,696 cycles for 128 units, 114.8 cycles per unit (required:
       128), 724 list reads

The figures come from ``make test`` (``test_walk.py``). A 4 KiB unit moves
128 beats on the host data path, which carries one beat a cycle, so the
walker must answer a 4 KiB unit in 128 cycles or less on average to keep
that path busy. PRP commands and SGL commands with large data blocks meet
this. One command alone is limited by the eight units that its lane can
hold.

SGL units of many small data blocks meet it with little margin. In the
test, 16 commands share the eight lanes and their units are interleaved, so
every unit reloads its lane with empty frames. Its walk then needs two
dependent host round trips: the blocks of its own list, and the blocks of
the next list, whose address is in the last block of the first. The
fastest unit takes 878 cycles from request to answer, so the eight lanes
cover about 110 cycles a unit at best.

Stop, clear and reset
---------------------

While ``i_ctrl.stop`` or ``i_ctrl.clear`` is high the walker drops every
unit in progress without an answer, empties every lane without writing its
walk state back, and drains the beats of list reads already issued. New
unit requests are taken and discarded, at most one every other cycle as at
any other time. A list read, segment or unit error that is presented but
not taken is withdrawn in the next cycle, because the DMA takes no segment
and no list read during stop. A list read taken in the cycle that stop
rises is counted, and its beats are drained. ``o_idle`` rises once every
read has returned and nothing is held.

``rst_n`` returns all control state to idle, and every ready of the walker,
including those between its stages, is low while it is asserted. The walk
state RAM is not cleared, so you must write a context before the first unit
of each command.
