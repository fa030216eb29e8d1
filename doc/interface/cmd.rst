Command table and validator
===========================

The command table (``bnv_cmd_table``) gives every I/O SQE a tag, registers
its (SQID, CID) key, checks the command and either queues it for the
back-end scheduler or completes it at once with an error status. When the
scheduler reports the end of a command, the table builds its completion,
releases the key and the tag and returns the tag credit to the arbiter.

Pipeline
--------

SQEs of one SQ arrive on ``sqe`` in fetch order, which is their order in
the SQ. SQEs of different SQs arrive in any order, the order in which their
host reads return, so the table keeps no order across SQs.

An SQE is taken on ``sqe`` when a tag is ready and the entry stage is
empty. It then passes through six stages, one clock each when nothing
stalls:

#. Entry stage. The SQE waits here until the key stage is empty and no Abort
   lookup holds the key RAM, and its key set is read as it moves on.
#. Key stage. The key set is compared with the SQE's key. The key is
   inserted unless it conflicts.
#. Decode stage. Opcode, FUSE, PSDT, NSID and PRP1 offset are checked, the
   namespace is looked up and the low half of ``SLBA + NLB + 1`` is formed.
#. Range stage. The end LBA is completed and compared with NSZE, the
   transfer size is compared with MDTS and the first failing check is
   chosen.
#. Output register. A good command writes its walker context on ``ctx``,
   its completion context and its dispatch queue entry in one cycle. A
   failed one goes to the completion stage.
#. Completion stage, shared with command ends from ``done``. A command end
   is registered before its completion context is read.

An SQE is taken at most every second cycle, which matches the rate at which
SQEs arrive (two beats each). From an SQE taken to ``disp`` valid is six
cycles when the dispatch queue is empty.

Dispatch queue
--------------

The scheduler holds 256 command contexts, while 4,096 commands can be in
flight. Validated commands therefore wait in a dispatch queue
(``bnv_cmd_queue``) of 4,096 entries, one per tag, so that every fetched
command keeps its tag and key while it waits. The queue is a FIFO of
``disp_cmd_t``, the fields that the scheduler reads when it takes a command,
held in a ``bnv_ram_1r1w``. It takes one command a cycle and hands out one a
cycle.

A command that finds the queue, its prefetch buffer and the ``disp`` output
register empty is written straight into the output register. One that
finds only the RAM empty is written into the four-entry prefetch buffer.
Otherwise it is written to the RAM. An entry read from the RAM spends one
cycle in a flag stage, where its Abort mark is read, and then enters the
prefetch buffer. The RAM is read while the buffer has room for the read and
the two still in flight, so one read a cycle is kept up with registered
counts. The head of the prefetch
buffer is checked and moves into the output register, where the namespace
entry is read from the namespace table by the command's namespace index (all
zeros for a Flush with NSID FFFFFFFFh). The check ends the command instead of
dispatching it in these cases, first match wins:

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - Marked by an Abort while queued
     - Completes with 07h
   * - SQ not enabled
     - Completes with 08h
   * - Namespace entry written after the command left the range stage (see
       `Namespace entry writes`_), or the namespace no longer active (not
       checked for a Flush with NSID FFFFFFFFh)
     - Completes with 0Bh
   * - ``ctrl.stop``
     - Dropped without a completion

Such a command leaves the check through a one-entry register and sends its
tag and status to the completion stage, which takes it in turn with the
command ends on ``done`` and reads its context by tag. A waiting end of this
kind takes the completion stage in the next cycle, and an end on ``done``
takes the cycle after that. A command waiting in the queue is not started, so an Abort of it always
succeeds. An Abort never searches the RAM. Two flag RAMs indexed by tag say
which tags are in the queue RAM and which of them an Abort has marked, and
the entries of the flag stage and the prefetch buffer are compared with the
Abort tag:

.. list-table::
   :header-rows: 1

   * - RAM
     - Shape
     - Bits of a tag
   * - ``u_push_flags``
     - 64 x 64, 64 tags a row
     - P, inverted when the tag is written to the queue RAM
   * - ``u_pop_flags``
     - 128 x 64, 32 tags a row
     - O, inverted when the tag is read back, and M, the Abort mark

A tag is in the queue RAM while P and O differ. Each flag is changed by a
read-modify-write, read in one cycle and written in the next, and a read of
the row being written takes the new word from a bypass register. Pushes keep
the push flags to themselves, and entries read back keep the pop flags, so
the queue still takes one command and hands out one a cycle. When an Abort
has found the tag of the command, the queue reads the tag's flags once (at
most three cycles, in cycles without a push or a read-back) and then follows
every change of them, so the probe is still answered in the cycle it is
made. A mark for a command in the queue RAM is written to M in a cycle
without a read-back, and the queue RAM reads wait up to two cycles for it.
An entry read back takes M, and a mark still waiting for its write, into its
prefetch buffer entry, and M is cleared. A flag row that has not been
written since reset or ``ctrl.clear`` reads as zero, so neither needs a RAM
sweep. Note that the queue runs in order, so a queued command of a deleted
SQ completes only when the commands ahead of it have left the queue.

Tags
----

The 4,096 tags come from a counter after reset or clear, and from a free
list once the counter has handed out every tag, so no initialisation sweep
is needed. Two tags are kept ready, because a free-list read takes two
cycles to reach the output and the next SQE can be offered in the cycle
after a take. A tag is released when the completion engine has taken its
``cpl_t`` (and the error record, if there is one), or when the completion is
dropped under stop. The release pulses ``o_tag_free_valid`` with the SQ
number one cycle later. The arbiter reserves a tag credit for every I/O SQE
it fetches, so a tag is always ready when an SQE arrives.

Key table
---------

In-flight keys are held in a set-associative table of 1,024 sets and eight
ways, one 288-bit RAM word a set that holds the key (SQID and CID) and the
tag of every way. The set index is
``CID[9:0] ^ CID[15:10] ^ {SQID[3:0], 6'b0} ^ SQID[7:4]``. At other sizes
the table has ``TAGS`` / 4 sets of eight ways, and the set index XORs the
CID cut into pieces of log2(``TAGS`` / 4) bits, SQID[3:0] in its top four
bits and SQID[7:4]. The table has twice as many ways as there are tags, so
that a set rarely fills even with every tag in use. A command whose key
matches a valid way completes with Command ID Conflict. Its own tag is used
for that completion, and the existing entry is not touched. Otherwise the
key is written into the lowest free way with its tag, and it is cleared when
the tag is released. Only the Abort lookup reads the tags.

A way is valid while its insert flag and its release flag differ. Both
live in RAMs of 128 rows of 64 bits, each row the eight ways of eight sets.
An insert inverts the insert flag of its way (``u_insert_flags``, read with
the set's line and written with it). A release inverts the release flag
(``u_release_flags``), read in the release cycle and written in the next
with a bypass for back-to-back releases of one row, and writes the same word
to a copy (``u_release_copy``) that is read with the set's line, so that
releases keep a read port of their own. The key stage follows every release
of its set while it waits, and a release counts from the cycle after it. A
row that has not been written since reset or ``ctrl.clear`` reads as zero,
so a clear empties the table in one cycle with no RAM sweep.

When all eight ways of the set are valid and none matches, the SQE waits in
the key stage, and no further SQE is taken, until a command of that set is
released. While ``ctrl.stop`` is set the SQE passes without a key instead,
because it will be dropped and the commands that hold the set may never
end. Note that with CIDs that the hash does not spread evenly, a set can
still fill while the table is far from full, and the stall then lasts until
a command of that set completes. Because only the key stage writes the RAM and a new SQE's set is read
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
   * - 0
     - The SQ is not enabled (SQ table ENABLE clear, an SQ deletion)
     - Command Aborted due to SQ Deletion (08h)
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
   * - 9
     - The namespace entry was written in the decode stage's read cycle or
       while the command was in the range stage (see `Namespace entry
       writes`_). Flush with NSID FFFFFFFFh passes.
     - Invalid Namespace or Format (0Bh)

Every status above except 08h has DNR set. The SQ's ENABLE bit is
sampled in the decode stage. Verify, Write Zeroes and Flush carry no data,
so their PRP1 is not checked. PRP2 and SGL descriptors are checked by the
walker.

Validated command
-----------------

The validator's result is a ``cmd_t``. The command table splits a good one
into three writes: the ``walk_ctx_t`` on ``ctx``, the completion context
(SQID, CID, namespace, SLBA and key location) and the dispatch queue entry.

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
   * - ``ns_all``
     - Set for Flush with NSID FFFFFFFFh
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
   * - ``ns_epoch``
     - The entry's write count, read with ``nsi``

The walker context is written for Read, Write, Compare and Dataset
Management. Its ``host_meta`` is set when the namespace has metadata and
PRACT does not strip protection information. The command leaves the
validator only in a cycle in which the walker takes its context, and the
walker gives its lane write-backs the port first.

Dispatched command
------------------

``disp`` carries a ``disp_t``: the ``disp_cmd_t`` held in the dispatch queue
and the namespace entry ``nsi`` read when the command entered the output
register. ``disp_cmd_t`` holds ``tag``, ``sqid``, ``opcode``, ``ns``,
``nlb``, ``fua``, ``deac``, ``pract``, ``prchk``, ``eilbrt``, ``elbat``,
``elbatm``, ``ns_epoch``, ``ns_all`` and the four DSM fields as in
``cmd_t``, and ``slba`` bits 35:0 (``GLBA_W``). The ``nsi`` of a Flush with
NSID FFFFFFFFh is all zeros. Data pointers and CID are not sent, because the walker
and the completion stage keep their own copies.

Completions
-----------

A command end on ``done`` is taken in any cycle in which the previous one
has moved on. Command ends from ``done`` and commands ended in the dispatch
queue take turns when both wait. Their SQID, CID, namespace and SLBA come
from a per-tag context RAM written when the command enters the dispatch
queue. The completion stage takes command ends and validation failures in
turn when both wait. It sends ``cpl_t`` with the
status and DW0 of the end (DW0 0 for a validation failure) and, for any
status other than success, an ``err_rec_t`` with SQID, CID, status,
namespace and SLBA on ``err``. The two streams are independent, and the tag
is released once both have been taken.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``sqe``
     - ``sqe_t`` stream in
     - I/O SQEs from the arbiter
   * - ``o_tag_free_valid``, ``o_tag_free_sqid``
     - pulse
     - Tag released, with the SQ it belonged to
   * - ``ctx``
     - ``walk_ctx_t`` stream out
     - Walker context of a validated Read, Write, Compare or Dataset
       Management command
   * - ``disp``
     - ``disp_t`` stream out
     - Validated command to the scheduler, from the dispatch queue
   * - ``done``
     - ``done_t`` stream in
     - Command end from the scheduler
   * - ``cpl``, ``err``
     - ``cpl_t``, ``err_rec_t`` streams out
     - Completion and error log record
   * - ``i_sq_enabled``
     - 129 bits
     - ENABLE bit of every SQ table entry
   * - ``i_sq_delete_valid``, ``i_sq_delete_qid``
     - pulse
     - ENABLE of an enabled SQ cleared by a configuration write
   * - ``o_cancel_valid``, ``o_cancel``
     - ``cancel_req_t`` pulse
     - Cancel request to the scheduler, by tag (Abort, 07h) or by SQ
       (deletion, 08h)
   * - ``i_cancel_rsp_valid``, ``i_cancel_rsp``
     - pulse
     - Answer to a request by tag, three cycles after the request
   * - ``o_idle``
     - level
     - No SQE in the pipeline and no completion or release pending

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
   * - 0x104
     - ABORT
     - 7:0, 31:16
     - W
     - 0
     - SQID and CID of the command to abort. A write starts a request unless
       one is busy, in which case it is ignored. Reads return the last
       request started.
   * - 0x108
     - ABORT_STATUS
     - 0
     - RO
     - 0
     - BUSY. A request is being answered.
   * -
     - 
     - 1
     - RO
     - 0
     - DONE. The last request has its answer.
   * -
     - 
     - 2
     - RO
     - 0
     - NOT_ABORTED. The answer of the last request, the value for DW0 bit 0
       of the Abort CQE.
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

DONE and NOT_ABORTED keep their values until the next request starts. A
hard reset clears them, and a controller reset does not. Other addresses
from 0x100 to 0x13F and from 0x3000 to 0x33FF read as zero.
Reads are answered one cycle after the request. A change to MDTS applies to
commands that leave the range stage after the cycle of the write.

Namespace entry writes
~~~~~~~~~~~~~~~~~~~~~~

The validator reads a command's namespace entry when the command leaves the
decode stage, and the walker context is built from that copy. The dispatch
queue reads the entry again when the command moves into the ``disp`` output
register. The command table ends every command that a write reaches
between the two reads with Invalid Namespace or Format (0Bh), so the walker
and the scheduler never see two formats for one command. You can change an
active namespace while commands to it are in flight, but those commands
can then end with 0Bh.

A write counts when it is to one of the words 0x00 to 0x10 of an entry and
is not refused by a format, whatever its value and whether or not it
changes the entry. Let *W* be the cycle of a counted write on the
configuration bus, *R* the cycle in which a command leaves the decode stage
and *D* the cycle in which it moves into the output register (``disp`` is
valid from *D* + 1). The rule applies to a command that fails no other check
of the validator or of the queue head, is not dropped by ``ctrl.stop``, and
is not a Flush with NSID FFFFFFFFh. Such a command ends with 0Bh if, and
only if, a counted write to its entry has *R* ≤ *W* < *D*, however many
counted writes there are. A write in cycle *R* or later that comes before
the command leaves the range stage ends it there (check 9 above), and a
later one ends it at the queue head. The other statuses take precedence as
the two check tables give them.

In terms of the ``sqe`` and ``disp`` streams:

- A command whose SQE is taken in cycle *W* − 2 or later reads the new entry
  and is not affected by the write.
- A command that is valid on ``disp`` in cycle *W* + 1 or earlier was loaded
  with the old entry and is not affected either.
- *R* is three cycles after the SQE is taken when no stage holds the
  command, and later by the length of any hold. A command whose SQE is
  taken in cycle *W* − 3 or earlier and held nowhere before the range
  stage, and that is not valid on ``disp`` by cycle *W* + 1, ends with 0Bh.
- Any other command can end either way.

Each entry keeps a write count (13 bits, ``ns_epoch`` in ``cmd_t`` and
``disp_cmd_t``), and a command carries the count read in cycle *R*. A
counted write advances the count only if a good command has left the range
stage with the current count since the count last advanced, and otherwise
leaves it as it is. A write that does not advance the count finds every
queued command of that namespace already holding an older count, so it
changes no outcome. Every advance after the first that a waiting command sees is
owed to a different good command queued behind it, and those are fewer
than the 4,096 tags, so the count cannot come back to the waiting
command's count before the queue head compares them. The counts and the
advance flags are cleared by a hard reset and kept by ``ctrl.clear``.

Errors, stop and reset
----------------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Behaviour
   * - ``ctrl.stop``
     - SQEs still arriving are taken and checked. Good commands are not
       queued. The dispatch queue stops reading its RAM, and the commands in
       its flag stage and prefetch buffer are dropped, while the one presented on ``disp``
       stays valid until taken. Every command end on ``done`` is taken.
       None of these produces a completion, but each releases its key and
       tag and pulses ``o_tag_free_valid``. A completion already presented
       stays valid until taken. Commands left in the queue RAM keep their
       tags until ``ctrl.clear``. ``o_idle`` is high when no SQE is in the
       pipeline, the queue is empty apart from its RAM, and no completion
       or release is pending.
   * - ``ctrl.clear``
     - Every tag becomes free, every key is removed (every flag row reads
       as zero from the next cycle) and the pipeline and the dispatch queue
       are emptied. A busy Abort
       request ends with NOT_ABORTED = 1. The namespace table, MDTS and
       ABORT_STATUS are kept.
   * - Hard reset
     - As clear, and the registers take their reset values.
   * - Abort or SQ deletion during ``ctrl.stop``
     - An Abort answers NOT_ABORTED = 1. Commands cancelled before the stop
       are dropped like every other command.
   * - Command end for a tag not in flight
     - Not detected. The scheduler must name only dispatched tags.

Where requests meet
-------------------

- A release and an insert in the same cycle never use the same way. A
  release in the cycle in which a waiting SQE checks its set is seen one
  cycle later.
- A command end and a validation failure that reach the completion stage
  together are taken in turn, so neither waits more than one completion.
- A released tag can be handed out again at once. Its completion context
  and walker context are written again when it next leaves the validator.
  A walker lane still holding the old command's state for that tag drops
  it when the new context is written.
- An Abort and the command's own end: whichever reaches the completion
  stage first decides. A cancel that the scheduler applies before it
  presents the end gives 07h and NOT_ABORTED = 0. An end presented first
  completes normally and gives NOT_ABORTED = 1.
- An Abort and a unit's slot bind in the same cycle: the cancel masks the
  bind, so the command is cancelled. A bind one cycle earlier makes the
  command started.
- An Abort lookup and a key insert to the same set in the same cycle: the
  lookup sees the set before the insert, so the new command is not yet in
  flight.
- An Abort and an SQ deletion cancelling the same command in the same cycle:
  the Abort wins and the command ends with 07h.

Abort
-----

Firmware runs the Abort admin command through the ABORT and ABORT_STATUS
registers:

#. Write ABORT with the SQID in bits 7:0 and the CID in bits 31:16.
#. Poll ABORT_STATUS until DONE is set. DONE is set at most 64 cycles after
   the write, and BUSY clears in the same cycle.
#. Place NOT_ABORTED in DW0 bit 0 of the Abort CQE.

A command is *in flight* from the cycle its key is inserted in the key
table until its command end or its validation failure enters the
completion stage. A command end counts as entered once the scheduler
presents it on ``done``. A command is *started* once its first unit is bound
to a data buffer slot. For Dataset Management that unit is the range list.
For Flush it is the flush request, which is queued to the tracker in the
cycle its slot is bound. Until then nothing of the command has reached the
back end, the tracker's request stream or the host data path.

.. list-table:: Abort outcomes
   :header-rows: 1

   * - Case
     - NOT_ABORTED
     - The command
   * - In flight and not started
     - 0
     - Completes with Command Abort Requested (07h, SCT 0h, DNR clear)
       through the normal completion path, on its own CQ with its SQID and
       CID, with an error log record. Its units still waiting for a slot
       are dropped without one.
   * - In flight and started
     - 1
     - Runs to completion with its own status
   * - SQID 0 or above 128
     - 1
     - Not affected
   * - Not in flight: never fetched, failed validation, or its completion
       has entered the completion stage
     - 1
     - Not affected
   * - Already cancelled by an earlier Abort or by an SQ deletion
     - 1
     - Completes with the status of that cancellation
   * - Its SQ is being deleted (ENABLE clear)
     - 1
     - Completes as the SQ deletion rules say
   * - The controller is stopping or disabled (``ctrl.stop`` set or
       ``ctrl.enable`` clear) when the request starts or while it is busy
     - 1
     - Dropped by the controller reset like every other command

In every case a command gets exactly one CQE, and NOT_ABORTED is 0 exactly
when that CQE carries 07h.

The request first reads the key set on the key RAM's read port, which it
takes ahead of a new SQE once the key stage is empty, and compares the key
with every valid way. A miss answers NOT_ABORTED = 1, and so does a way that
is released in the compare cycle. A hit gives the tag, and a tag found in
the completion stage answers NOT_ABORTED = 1. Otherwise, once the dispatch
queue has loaded the flags of the tag (two or three cycles later), the
validator, the dispatch queue and the scheduler are probed in one cycle:

- A command in the validator's decode or range stage is marked and leaves
  the range stage with 07h, whatever its checks say. The answer is
  NOT_ABORTED = 0.
- A command in the dispatch queue RAM or check stage is marked and ends
  with 07h when it reaches the check stage. The answer is NOT_ABORTED = 0,
  and the scheduler is not probed. A command there that an earlier Abort
  has already marked keeps its mark, and the answer is NOT_ABORTED = 1. A
  command leaving the check stage in the probe cycle is not marked, and the
  scheduler finds it on ``disp``.
- The cancel request leaves on ``o_cancel`` in the cycle after the probe,
  and the scheduler answers cancelled, started or not held three cycles
  after that.
  A command presented on ``disp`` but not yet taken counts as cancelled,
  and the scheduler cancels it when it takes it.
- A command that neither holds is between them or entering the completion
  stage, and the probe is repeated until one of them answers or the
  command ends.

A request that has no answer 48 cycles after the write, because the key
stage stayed full or the probes found nothing, ends with NOT_ABORTED = 1
and changes nothing.

Note that an SQE that has been read from host memory but still waits in the
arbiter, because the command table is stalled or an older fetch of its SQ
has not returned, is not yet in flight.

SQ deletion
-----------

When firmware clears an SQ's ENABLE bit, the arbiter pulses the deletion to
the command table with the SQ number, and the command table sends the
scheduler a cancel request for that SQ with status 08h. Every command of the
SQ then ends with Command Aborted due to SQ Deletion (08h, SCT 0h, DNR
clear) and an error log record, unless it is already started:

- A command that reaches the decode stage while ENABLE is clear fails
  validation with 08h, which covers SQEs from a fetch issued before the
  deletion.
- A command that reaches the check stage of the dispatch queue while
  ENABLE is clear ends there with 08h.
- A command taken by the scheduler while ENABLE is clear is cancelled when
  it is taken.
- A command that the scheduler already holds and that is not started is
  cancelled by the request.

Started commands complete normally. A command already cancelled by an
Abort keeps 07h. The arbiter's BUSY bit tells firmware when every command
of the SQ has completed.

