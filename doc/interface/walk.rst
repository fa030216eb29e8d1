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
lanes, takes resolved units in the order in which they were accepted and
cuts their extents into segments. The resolver checks every entry or
descriptor of a unit before the segmenter starts it, so every error is
known before the first segment, and a unit is answered either with segments
or with one error. An SGL unit with more extents than the FIFO holds is
walked twice, first to check it and then to stream its extents (see SGL).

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
     - Number of lanes, a power of two of at least 2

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
     - One error instead of segments (tag, slot, status)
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

Descriptors are read in blocks. When the lane has no descriptor of the
current list buffered, it reads from the next descriptor to the end of the
list or to the end of the 512-byte aligned block that holds it, whichever
comes first. A block read is therefore at most 512 bytes (32 descriptors)
and never crosses a page. The lane keeps the block in the shared block RAM
and takes the following descriptors from it, also for later units of the
same command, until the block is used up. A block that a lane drops, because
the lane was given to another command, is read again from the next
descriptor when the command returns.

When the current descriptor is a Data Block, or a Bit Bucket on a read, and
covers the whole unit, the front end maps the unit itself and goes on to
the next request at once. Any other SGL unit is walked by the resolver,
which reads the blocks it needs. The lane takes no further unit until such
a unit is walked, because the next unit starts where this one ends.

A walked unit writes one extent for each data block or bit bucket that it
uses. When its first 31 extents fill the extent FIFO and the unit needs
more, the resolver notes the position of the next descriptor and walks on
without writing extents, only to check the rest of the unit. If it finds an
error, the unit is answered with that error as usual. Otherwise the unit is
handed to the segmenter with its first 31 extents, and the resolver walks
again from the noted position and writes the remaining extents as the
segmenter takes them. If the first pass read a further block after the
noted position, the second pass reads the blocks again from that position.
A block read that fails in the second pass is issued again until it
succeeds, because the unit has already sent segments and can no longer be
answered with an error. If the SGL in
host memory changes between the two passes, the data of the unit is
undefined, but the unit still ends with a segment that has ``last`` set.
Metadata with an SGL uses MPTR as a contiguous pointer, as with PRPs.

Errors
------

A unit that fails is answered with one ``xfer_err_t`` and no segments. Units
of the same command before it are unaffected. The scheduler should not send
further units of a command after an error, because the walk state past the
failing point is not defined.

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
   * - A list or descriptor block read issued for the unit returned ``err``
     - Data Transfer Error (04h)
   * - Bit bucket on a write, bad Segment or Last Segment descriptor
     - Invalid SGL Descriptor (0Dh)
   * - SGL data blocks end before the unit
     - Data SGL Length Invalid (0Fh)
   * - Any other descriptor type
     - SGL Descriptor Type Invalid (11h)

A read error takes priority over an offset error of the same unit. For an
SGL the first error met along the walk is reported. A failed block read
fails the unit that issued it, even when the bad bytes hold descriptors
that only a later unit would use. Because blocks end on 512-byte aligned
boundaries, the unit that issues the read covering a given descriptor is
the first unit that needs a descriptor of that block, whatever the lane
does between units.

Ordering
--------

Units are answered in the order they were accepted, whatever their
commands. A context written in the same cycle as a unit request for the
same tag is seen by that request. A context must not be rewritten while
its command still has units in the walker. A new context for a tag that a
lane still holds replaces the lane's copy, which is then never written
back.

List reads of different lanes are issued in any order, at most 16 at once
(the list client's reads in the DMA engine). Their returns must come back
in request order, as the DMA engine delivers them, and the walker routes
each read's beats to the lane that issued it. A lane's resolver never
holds the beat stream waiting for room. A lane pushes a PRP unit only when
its extent FIFO has room for every extent the unit can produce, and a
walked SGL unit buffers its whole block before it writes an extent.

Throughput
----------

A lane's front end takes about eight cycles for each unit and the
segmenter sends one segment per cycle, with one idle cycle for each extent.
The unit testbench measures the rate with a host that answers every list
read after exactly 400 cycles and with no backpressure.

.. list-table::
   :header-rows: 1

   * - Case
     - Measured
   * - One PRP-list command of 64 units of 4 KiB
     - 3,355 cycles, 52 cycles per unit (78 bytes per cycle)
   * - Two PRP-list commands and one single-Data-Block SGL command, six
       units of 4 KiB each, interleaved
     - 471 cycles for the 18 units
   * - Eight PRP-list and eight SGL commands of 128 KiB (SGL lists of eight
       4 KiB data blocks), units interleaved
     - 13,332 cycles for 512 units, 26 cycles per unit (157 bytes per
       cycle), 16 list reads outstanding at most
   * - Eight read and eight write SGL commands of 32 KiB, each 4 KiB unit
       scattered over 64 data blocks of 64 bytes in lists of 63, units
       interleaved
     - 122,054 cycles for 128 units, 954 cycles per unit (required: 128)

A 4 KiB unit moves 128 beats on the host data path, which carries one beat
a cycle, so the walker must answer a 4 KiB unit in 128 cycles or less on
average to keep that path busy. PRP commands and SGL commands with large
data blocks meet this. One command alone is limited by the eight units that
its lane can hold. More SGL commands than lanes read their blocks again
each time they return to a lane.

SGL units of many small data blocks miss the rate by a factor of about
seven. A lane reads one descriptor block at a time, the second pass reads
again the blocks past the first 31 extents, and units are answered in
order, so the unit at the head waits a host round trip for each block of
its second pass.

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
