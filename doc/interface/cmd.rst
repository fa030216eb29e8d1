Command table and validator
===========================

The command table (``bnv_cmd_table``) gives every I/O SQE a tag, registers
its (SQID, CID) key, checks the command and either dispatches it to the
back-end scheduler or completes it at once with an error status. When the
scheduler reports the end of a command, the table builds its completion,
releases the key and the tag and returns the tag credit to the arbiter.

Pipeline
--------

An SQE is taken on ``sqe`` when a tag is ready and the key stage is empty.
It then passes through five stages, one clock each when nothing stalls:

#. Key stage. The key set is read and compared with the SQE's key. The key
   is inserted unless it conflicts.
#. Decode stage. Opcode, FUSE, PSDT, NSID and PRP1 offset are checked, the
   namespace is looked up and the low half of ``SLBA + NLB + 1`` is formed.
#. Range stage. The end LBA is completed and compared with NSZE, the
   transfer size is compared with MDTS and the first failing check is
   chosen.
#. Output register. A good command is presented on ``disp``. A failed one
   goes to the completion stage.
#. Completion stage, shared with command ends from ``done``.

An SQE is taken at most every second cycle, which matches the rate at which
SQEs arrive (two beats each). From an SQE taken to ``disp`` valid is four
cycles.

Tags
----

The 4,096 tags come from a counter after reset or clear, and from a free
list once the counter has handed out every tag, so no initialisation sweep
is needed. A tag is released when the completion engine has taken its
``cpl_t`` (and the error record, if there is one), or when the completion is
dropped under stop. The release pulses ``o_tag_free_valid`` with the SQ
number one cycle later. The arbiter reserves a tag credit for every I/O SQE
it fetches, so a tag is always ready when an SQE arrives.

Key table
---------

In-flight keys are held in a set-associative table of 1,024 sets and eight
ways, one 192-bit RAM word a set, with the 8,192 valid bits in flops so that
a clear empties the table in one cycle. The set index is
``CID[9:0] ^ CID[15:10] ^ {SQID[3:0], 6'b0} ^ SQID[7:4]``. The table has
twice as many ways as there are tags, so that a set rarely fills even with
every tag in use. A command whose key matches a valid
way completes with Command ID Conflict. Its own tag is used for that
completion, and the existing entry is not touched. Otherwise the key is
written into the lowest free way, and it is cleared when the tag is
released.

When all eight ways of the set are valid and none matches, the SQE waits in
the key stage, and no further SQE is taken, until a command of that set is
released. While ``ctrl.stop`` is set the SQE passes without a key instead,
because it will be dropped and the commands that hold the set may never
end. Note that with CIDs that the hash does not spread evenly, a set can
still fill while the table is far from full, and the stall then lasts until
a command of that set completes. Because only the key stage writes the RAM and a new SQE is read
only while the key stage is empty, a set is never read while an insert to it
is pending, so no forwarding is needed.

Checks
------

Each check ends the command with its status. When several fail, the first in
this table is reported.

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - Status
   * - 1
     - The (SQID, CID) key is in flight
     - Command ID Conflict (03h)
   * - 2
     - FUSE (DW0 bits 9:8) is not zero
     - Invalid Field (02h)
   * - 3
     - Opcode is not Flush, Write, Read, Compare, Write Zeroes, Dataset
       Management or Verify
     - Invalid Opcode (01h)
   * - 4
     - PSDT is 11b, or 01b or 10b in a build without SGL_EN
     - Invalid Field (02h)
   * - 5
     - NSID is 0, above 32, or names an inactive namespace. Flush with NSID
       FFFFFFFFh passes.
     - Invalid Namespace or Format (0Bh)
   * - 6
     - Read, Write, Compare, Verify or Write Zeroes with
       ``SLBA + NLB + 1 > NSZE``, using the full 64-bit SLBA
     - LBA Out of Range (80h)
   * - 7
     - Read, Write or Compare with ``(NLB + 1) x block size`` above
       ``2^MDTS x 4 KiB`` (MDTS not 0). The block size is 512 bytes or
       4 KiB and excludes metadata.
     - Invalid Field (02h)
   * - 8
     - Read, Write, Compare or Dataset Management with PSDT 00b and PRP1
       bits 1:0 not zero
     - Invalid PRP Offset (13h)

Every status above has DNR set. Verify, Write Zeroes and Flush carry no data,
so their PRP1 is not checked. PRP2 and SGL descriptors are checked by the
walker.

Dispatched command
------------------

.. list-table:: ``cmd_t`` fields
   :header-rows: 1

   * - Field
     - Source
   * - ``tag``, ``sqid``
     - Tag given at entry, SQ number of the fetch
   * - ``cid``, ``opcode``, ``psdt``
     - DW0 bits 31:16, 7:0 and 15:14
   * - ``ns``
     - NSID minus 1, or 0 for Flush with NSID FFFFFFFFh
   * - ``mptr``, ``dptr1``, ``dptr2``
     - DW4-5, DW6-7, DW8-9
   * - ``slba``, ``nlb``
     - DW10-11 and DW12 bits 15:0, for the five LBA commands, else 0
   * - ``fua``, ``pract``, ``prchk``
     - DW12 bits 30, 29 and 28:26, for the five LBA commands
   * - ``deac``
     - DW12 bit 25, for Write Zeroes only
   * - ``eilbrt``, ``elbat``, ``elbatm``
     - DW14, DW15 bits 15:0 and 31:16, for the five LBA commands
   * - ``dsm_nr``, ``dsm_idr``, ``dsm_idw``, ``dsm_ad``
     - DW10 bits 7:0 and DW11 bits 0, 1 and 2, for Dataset Management only
   * - ``nsi``
     - The namespace entry, or all zeros for Flush with NSID FFFFFFFFh

Note that a broadcast Flush is dispatched with ``ns`` 0 and a zero ``nsi``,
so you tell it apart from a Flush of NSID 1 by the zero ``nsi.nsze`` only if
namespace 1 is not empty.

Completions
-----------

A command end on ``done`` is taken in any cycle in which the previous one
has moved on. Its SQID, CID, namespace and SLBA come from a per-tag context
RAM written at dispatch. The completion stage takes command ends and
validation failures in turn when both wait. It sends ``cpl_t`` with the
status and DW0 of the end (DW0 0 for a validation failure) and, for any
status other than success, an ``err_rec_t`` with SQID, CID, status,
namespace and SLBA on ``err``. The two streams are independent, and the tag
is released once both have been taken.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x100
     - MDTS
     - 3:0
     - RW
     - 5
     - Maximum data transfer of 2^MDTS x 4 KiB, 0 for no limit
   * - 0x3000 + 32n + 0x0
     - NSZE_LO
     - 31:0
     - RW
     - 0
     - Size of namespace n+1 in blocks, bits 31:0
   * - 0x3000 + 32n + 0x4
     - NSZE_HI
     - 7:0
     - RW
     - 0
     - Size bits 39:32
   * - 0x3000 + 32n + 0x8
     - BASE_LO
     - 31:0
     - RW
     - 0
     - First global block index, bits 31:0
   * - 0x3000 + 32n + 0xC
     - BASE_HI
     - 3:0
     - RW
     - 0
     - First global block index, bits 35:32
   * - 0x3000 + 32n + 0x10
     - LBADS4K
     - 0
     - RW
     - 0
     - 4 KiB blocks (512-byte blocks when clear)
   * -
     - META8
     - 1
     - RW
     - 0
     - Eight bytes of metadata a block
   * -
     - EXT_LBA
     - 2
     - RW
     - 0
     - Metadata at the end of each block's data (extended LBA)
   * -
     - PI_TYPE
     - 5:4
     - RW
     - 0
     - Protection type, 0 for none
   * -
     - PI_FIRST
     - 6
     - RW
     - 0
     - Protection information in the first eight metadata bytes
   * -
     - DRB
     - 10:8
     - RW
     - 0
     - Deallocation read behaviour
   * -
     - DULBE
     - 12
     - RW
     - 0
     - Deallocated or unwritten block error enabled
   * -
     - ACTIVE
     - 31
     - RW
     - 0
     - Namespace active

Other addresses from 0x100 to 0x13F and from 0x3000 to 0x33FF read as zero.
Reads are answered one cycle after the request. A change to a namespace
entry or to MDTS applies to commands that reach the decode stage after the
write, so you must not change an active namespace while commands to it are
in flight.

Errors, stop and reset
----------------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Behaviour
   * - ``ctrl.stop``
     - SQEs still arriving are taken and checked. Good commands are not
       dispatched (except one already presented on ``disp``, which stays
       valid until taken). Every command end on ``done`` is taken. Neither
       produces a completion, but both release their key and tag and pulse
       ``o_tag_free_valid``. A completion already presented stays valid until
       taken. ``o_idle`` is high when no SQE is in the pipeline and no
       completion or release is pending.
   * - ``ctrl.clear``
     - Every tag becomes free, every key is removed (the valid bits are
       cleared in one cycle) and the pipeline is emptied. The namespace
       table and MDTS are kept.
   * - Hard reset
     - As clear, and the registers take their reset values.
   * - Command end for a tag not in flight
     - Not detected. The scheduler must name only dispatched tags.

Where requests meet
-------------------

- A release and an insert in the same cycle never use the same way. A
  release in the cycle in which a waiting SQE checks its set is seen one
  cycle later.
- A command end and a validation failure that reach the completion stage
  together are taken in turn, so neither waits more than one completion.
- A released tag can be handed out again at once. Its context word is
  written again at its next dispatch.

Later work
----------

Abort by (SQID, CID) needs a lookup port into the key table for firmware.
It is not built yet.
