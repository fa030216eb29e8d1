SQ arbiter and fetcher
======================

The arbiter (``bnv_sq_arb``) keeps the state of the 129 submission queues,
picks the next queue with work, reserves completion queue entries for it and
reads up to eight SQEs from host memory in one read. It sends I/O SQEs to the
command table and admin SQEs to the mailbox, and reports each new SQ head to
the completion engine.

The unit is built from ``bnv_sq_pick`` (admin, round robin and weighted
choice over ``bnv_rr_pick`` instances), ``bnv_fetch_ctl`` (the fetch pipeline
from pick to host read), ``bnv_fetch_track`` (the outstanding-fetch table and
the order of each SQ) and ``bnv_fetch_ret`` (SQE assembly, head reports and
drops), with the queue state and configuration in ``bnv_sq_arb`` itself.

Queue state
-----------

The wide per-queue fields (base address, size and CQ number) are kept in
three small two-port RAMs. Tail, fetch pointer, head, enable, priority and
the in-flight count of each queue are kept in flops, because the doorbell
path, the fetch and the return path update them in the same cycle. A queue
has work when it is enabled and its tail differs from its fetch pointer. The
fetch pointer is the index of the next SQE to read. The head is advanced only
when the SQEs of a fetch have been taken downstream.

Registers
---------

The SQ table entry of queue ``y`` (0 to 128) is placed at ``0x1000 + 16*y``.
Entry 0 is the admin queue, which the register file writes when CC.EN is set.
Unused addresses from 0x1000 to 0x1FFF read as zero.

.. list-table:: SQ table entry and arbitration register
   :header-rows: 1

   * - Offset
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - +0x0
     - BASE_LO
     - 31:12
     - RW
     - undefined
     - Base address bits 31:12. The queue is physically contiguous and 4 KiB
       aligned, so bits 11:0 read as zero.
   * - +0x4
     - BASE_HI
     - 31:0
     - RW
     - undefined
     - Base address bits 63:32
   * - +0x8
     - SIZE
     - 15:0
     - RW
     - undefined
     - Queue size in entries, 0-based (up to 65,535)
   * - +0x8
     - CQID
     - 23:16
     - RW
     - undefined
     - Completion queue of this SQ
   * - +0x8
     - PRIO
     - 25:24
     - RW
     - 0
     - Priority class: 00b urgent, 01b high, 10b medium, 11b low
   * - +0xC
     - ENABLE
     - 0
     - RW
     - 0
     - Queue enabled. Setting it on a disabled queue clears tail, fetch
       pointer and head to 0.
   * - +0xC
     - BUSY
     - 1
     - RO
     - 0
     - A fetch of this SQ is in progress or outstanding, or a command of it
       has not yet been handed to the completion engine
   * - +0xC
     - HEAD
     - 31:16
     - RO
     - 0
     - Last head reported on ``sqhead``
   * - 0x1FF0
     - BURST
     - 2:0
     - RW
     - 7
     - Arbitration burst of 2^n SQEs a pick, 7 for no limit. A fetch never
       exceeds eight SQEs, so values 3 to 7 act alike.
   * - 0x1FF0
     - WRR
     - 7
     - RW
     - 0
     - Weighted round robin with urgent class. Reads 0 and cannot be set
       when the block is built without WRR_EN. The arbiter also runs
       weighted round robin while ``i_ams_wrr`` is high (CC.AMS 001b), and
       this bit then reads back as firmware last wrote it.
   * - 0x1FF0
     - LOW
     - 15:8
     - RW
     - 0
     - Low-class weight, 0-based
   * - 0x1FF0
     - MEDIUM
     - 23:16
     - RW
     - 0
     - Medium-class weight, 0-based
   * - 0x1FF0
     - HIGH
     - 31:24
     - RW
     - 0
     - High-class weight, 0-based

The RAM fields have no reset, so you must write BASE_LO, BASE_HI and SIZE
before you set ENABLE. Configuration reads are answered within four cycles
(one cycle of RAM port wait at most, one RAM read and one output register).

Doorbells
---------

An SQ tail doorbell on ``sqdb`` is accepted in any cycle in which the fetch
and configuration reads leave the queue RAM read port free. The size check
takes one cycle, and the new tail is written on the next clock. A doorbell is
invalid when any of these holds:

- the queue number is above 128,
- the queue is not enabled,
- the tail value is larger than SIZE.

An invalid doorbell does not change the tail and raises a one-cycle
``inv_sq_db`` pulse on ``o_evt``. A doorbell that arrives while
``ctrl.ready`` is low or ``ctrl.stop`` is high is discarded without an event,
and so is one still held in the doorbell register when ``ctrl.clear``
pulses. The register file already discards doorbells written at those
times, so this covers only doorbells queued before them.

Arbitration
-----------

The admin queue always goes first. Without weighted round robin, the I/O
queues are served in round robin order of queue number. With WRR set or
``i_ams_wrr`` high, urgent queues are served first in their own round robin,
then the high, medium and low classes take turns. A class receives its
weight plus one picks, then the next class with work takes over. A class
with no work is skipped and its turn passes at once. I/O queues are not
picked while no tag credit is left, and the admin queue is not picked while
no mailbox credit is left. A queue is not picked again while a fetch of it is
between pick and issue. When the queue next in order is in that state, the
arbiter waits for it rather than passing to another queue, so the round robin
order and the class turns are kept exactly. While the admin queue, or in weighted mode an urgent
queue, has work and waits for its own fetch to issue, the queues of lower
classes are not picked either, so the pipelined fetch keeps the strict order
of those classes.

At most seven fetches are between pick and issue: two in the pointer, table
and limit stages, one in the reservation stage and four reserved. They are
issued or dropped in pick order, and at most one of them belongs to each
queue. While the fetch table is full they wait, so the time from a pick to
its host read depends on when earlier reads return.

A block built without WRR_EN arbitrates exactly as the default build does
with ARB.WRR clear and CC.AMS 000b, so one doorbell sequence gives the same
order of fetch reads on both builds.

Each pick reads at most ``n`` SQEs, where ``n`` is the smallest of:

- eight, and the arbitration burst,
- the entries between the fetch pointer and the tail, up to the end of the
  ring,
- the entries left in the 4 KiB page of host memory,
- the tag credits (I/O queues only, 4,096 after reset or clear),
- the mailbox credits (admin queue only, four after reset or clear),
- the CQ grant.

Tag and mailbox credits are taken when ``n`` is set, and the part that a
smaller CQ grant leaves unused is returned with the grant. A mailbox credit
comes back when firmware pops an entry (``i_mbox_pop``) or when an admin SQE
is dropped. The mailbox credits are the free mailbox entries less the admin
SQEs on their way to it, so an admin SQE never waits for the mailbox and
firmware never holds up an I/O SQE.

The arbiter sends ``cqres`` with the CQ number and ``n``, and the read covers
exactly the number granted on ``cqres_rsp``. Up to four reservations are
outstanding, and their grants must come in request order.

A grant of zero means that the CQ is full. The queue is then passed over
until eight more fetches have been issued or until no other queue has work,
and it is tried again after that. Without this, a full admin CQ would take
every pick, because the admin queue goes first.

Fetch and return
----------------

The host read on ``fetch_rd`` is ``64*n`` bytes at ``base + 64*fetch_pointer``.
It is 64-byte aligned, never crosses a 4 KiB boundary and never exceeds 512
bytes, so the DMA engine issues it as one host read. The fetch control is a
pipeline of pick, queue RAM read, size calculation, limit, reservation and
issue, and it starts a fetch every second cycle. A queue is picked again nine
cycles after its previous pick at the earliest, so fetches of any size, down
to one SQE, are issued at one every two cycles while five or more SQs have
work and fetch table entries are free. On an idle block the read is issued ten cycles after the
doorbell is taken when the grant comes two cycles after the request.

A read holds its table entry for the host round trip, so one-SQE fetches
(ARB.BURST 0 or one SQE a queue) are limited to 32 SQEs a round trip.

Each read takes an entry of the 32-entry outstanding-fetch table (the lowest
free one), which holds its SQ number, admin flag, count and the head that
follows it. The entry number goes with the request on ``fetch_rd_entry`` and
comes back on every beat of the read on ``fetch_beat_entry``. At issue the
table links the read behind the youngest read of the same SQ still in the
table, and the read's bit in ``fetch_hold`` stays high until that older read
has left the table. A read of an SQ whose last outstanding read leaves in the
issue cycle is linked behind nothing. The DMA engine delivers a read whole,
once all its beats are in and its hold bit is low, and reads of different
entries never interleave. A read leaves the table when its last beat is taken.

SQEs therefore reach ``sqe`` and ``asqe`` in fetch order within one SQ and in
any order across SQs, which is the order in which their reads return. An admin
SQE and an I/O SQE are in any order as well. ``sqe`` and ``asqe`` have output
registers of their own, and an admin read is held in the store while the
admin register is full, so a waiting admin SQE never stops I/O SQEs.

Each beat pair is one SQE with bytes 0 to 31 first, sent with the SQ number of
its entry. After the last SQE
of a read has been taken downstream, the new head is sent on ``sqhead`` and
stored in HEAD, so the head of an SQ moves forward in ring order only. An I/O
SQE takes one tag credit, and credits come back one for each ``tag_free``
pulse.

A read that returns while an older read of its SQ is outstanding waits in the
DMA engine's fetch store. Its SQEs are not in flight, so an Abort of one of
them answers NOT_ABORTED = 1, and the command then runs.

Errors, stop and reset
----------------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Behaviour
   * - A returned beat has ``err`` set
     - The DMA engine sets ``err`` on every beat of a failed read. Every SQE
       of the read is dropped, ``host_fetch_err`` pulses once for it, and the
       credits of its I/O SQEs are returned. No head is reported for the
       read. The read still leaves the table in the order of its SQ, so
       later reads of the SQ are delivered as usual. The exception path sets
       CSTS.CFS.
   * - ``ctrl.stop``
     - No new pick is made, and a fetch in progress is abandoned at once.
       A read request already presented on ``fetch_rd`` is withdrawn,
       because the DMA takes no new client request during stop. This is the
       one case in which ``o_fetch_rd_valid`` falls without a transfer. Beats
       of outstanding reads are accepted in the order of their SQ and their
       SQEs dropped. ``o_idle`` rises once the table is empty, the fetch
       control is idle and the output registers are empty.
   * - ``ctrl.shutdown``
     - No new pick is made. A fetch already picked is still issued and
       delivered.
   * - ``ctrl.clear``
     - Every queue is disabled with tail, fetch pointer, head and in-flight
       count 0, the tag credits return to 4,096, the mailbox credits to
       four and the outstanding-fetch table is emptied. It is already
       empty, because clear follows ``o_idle``. The queue RAMs and the
       arbitration register keep their contents.
   * - ENABLE cleared (SQ deletion)
     - The queue is no longer picked, and a fetch of it that has not yet
       sent its CQ reservation is abandoned. A fetch whose reservation is
       already granted is still issued, so that no reserved CQ entry is
       lost, and its SQEs are delivered like those of reads already issued.
       SQEs not yet fetched are never fetched. The clearing write pulses
       ``o_sq_delete_valid`` with the queue number one cycle later, and
       ``o_sq_enabled`` follows ENABLE in the same cycle. The command table
       then completes every command of the SQ that is not started with
       08h.
   * - Hard reset
     - Every register above takes its reset value. The RAM fields are
       undefined.

Note that a fetch abandoned under stop does not return its CQ reservation.
The clear that ends the stop resets the reservations too.

SQ deletion
-----------

Firmware deletes an I/O SQ under traffic like this:

#. Clear ENABLE (write 0 to +0xC).
#. Poll +0xC until BUSY reads 0.
#. Post the Delete I/O SQ completion through the mailbox.

Every command of the SQ that is not started ends with Command Aborted due
to SQ Deletion (08h), and started commands complete normally. BUSY counts
every SQE of a fetch from the cycle the fetch is issued, and a command until
the completion engine has taken its completion. The engine writes CQEs in
the order it takes completions, so the Delete I/O SQ CQE follows every CQE
of the deleted queue. The CQ entries of a fetch are reserved before it is
issued, so the 08h completions never wait for CQ space.


- A doorbell and a fetch of the same queue in the same cycle: the fetch uses
  the tail it read when it picked the queue, and the new entries are fetched
  by a later pick.
- A configuration write to a queue's RAM fields while a fetch of that queue is
  in progress: the fetch uses the values it read when it picked the queue.
- The queue RAM read port: a fetch pick goes first, then a waiting
  configuration read, then a doorbell, which is held with ``o_sqdb_ready``
  low.
- A tag credit returned and a fetch issued in the same cycle are both
  counted.
- Enabling a queue again after a deletion: wait until BUSY reads 0. Then
  write BASE_LO, BASE_HI and SIZE, and set ENABLE, which clears tail, fetch
  pointer and head to 0. The first tail doorbell after that is served.
  Enabling a queue while BUSY is set is not supported.

Sizes
-----

The unit has three size parameters. The full sizes are the defaults, and the
layout of the unit alone uses the reduced ones (``syn/sizes.mk``).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Layout size
     - What it sizes
   * - ``QUEUES``
     - 129
     - 9
     - Submission queues, the admin queue included: the queue RAMs, the
       per-queue flops and the round-robin pickers
   * - ``TAGS``
     - 4,096
     - 256
     - Tag credits at reset and the width of the credit and BUSY counters
   * - ``ENTRIES``
     - 32
     - 8
     - Entries of the outstanding-fetch table

Every port keeps its full width at a reduced size. The unit then behaves as
one with fewer queues:

- a doorbell for a queue at or above ``QUEUES`` is an invalid doorbell;
- an SQ table entry at or above ``QUEUES`` ignores writes and reads as zero;
- ``o_sq_enabled`` bits at or above ``QUEUES`` are zero;
- only entries below ``ENTRIES`` are sent on ``fetch_rd_entry``, and the
  ``fetch_hold`` bits above them are zero.

Assertions check that every ``tag_free`` queue number is below ``QUEUES``
and every returned beat's entry is below ``ENTRIES``. Elaboration stops with
an error for fewer than 2 queues, fewer tags than one full fetch (8) or fewer
than 2 entries.

A read holds its table entry for the host round trip, so at 8 entries
one-SQE fetches are limited to 8 SQEs a round trip. A fetch also holds one
of the DMA engine's host read tags until its last SQE is taken, and the
unit takes no SQE while the command table's key stage waits on a full set.
The top therefore stops elaboration unless ``ENTRIES`` is at most half of
the DMA engine's read tags, so that list and data reads always find a tag.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``sqdb``
     - in
     - SQ tail doorbells (``db_t``), valid/ready
   * - ``i_ams_wrr``
     - in
     - CC.AMS is 001b, level from the register file. Selects weighted round
       robin like ARB.WRR.
   * - ``cqres``, ``cqres_rsp``
     - out, in
     - CQ entry reservation (``cq_res_t``) and its grant (0 to the count asked)
   * - ``tag_free``
     - in
     - One tag credit returned for the SQ named, one-cycle pulse
   * - ``fetch_rd``, ``o_fetch_rd_entry``
     - out
     - Host read request (``host_rd_req_t``) and its table entry
   * - ``fetch_beat``, ``i_fetch_beat_entry``
     - in
     - Returned beats (``host_rd_beat_t``), one read at a time, with the
       read's entry
   * - ``o_fetch_hold``
     - out
     - One bit an entry, high while the entry waits for an older read of
       its SQ
   * - ``sqe``, ``asqe``
     - out
     - I/O and admin SQEs (``sqe_t``)
   * - ``i_mbox_pop``
     - in
     - Firmware popped one admin SQE from the mailbox, one-cycle pulse
   * - ``sqhead``
     - out
     - New SQ head after a fetch's SQEs were taken (``sq_head_t``)
   * - ``o_evt``
     - out
     - ``inv_sq_db`` and ``host_fetch_err`` pulses
   * - ``o_idle``
     - out
     - No fetch in progress or outstanding and nothing held for output
   * - ``o_sq_enabled``
     - out
     - ENABLE bit of every queue, 129 bits
   * - ``o_sq_delete_valid``, ``o_sq_delete_qid``
     - out
     - Pulse when a configuration write clears ENABLE of an enabled queue
