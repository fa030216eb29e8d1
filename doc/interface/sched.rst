Back-end scheduler
==================

The back-end scheduler (``bnv_be_sched``) runs every dispatched I/O command
as a series of units. A unit is one 4 KiB-aligned group of blocks: eight
512-byte blocks or one 4 KiB block, where the first and last units of a
command can hold fewer. For each unit the scheduler asks the allocation
tracker which blocks are deallocated, takes a slot in the data buffer, starts
the host transfer, has the tracker put the back-end request on the stream,
moves the unit's data between the slot and the back end, and frees the slot
when the unit has finished. When every unit of a command has finished it
reports the command end to the command table.

The unit is built from these blocks.

.. list-table::
   :header-rows: 1

   * - Block
     - Job
   * - ``bnv_sched_ctl``
     - Takes commands, splits them into units, keeps 256 command contexts
       (unit count, first error, tag) and reports command ends. Sends the
       Dataset Management job.
   * - ``bnv_sched_lookahead``
     - A 128-entry ring of units in issue order. Sends ``TRK_LOOKUP`` for
       Read, Verify and Compare units as they enter the ring, and binds the
       head unit to a slot once its lookup has returned.
   * - ``bnv_sched_trk``
     - Sends tracker operations and routes tracker answers. Arms the
       watchdog.
   * - ``bnv_sched_rsp``
     - Keeps the state of every slot, takes back-end responses, host
       transfer events and watchdog timeouts, fences slots, retires finished
       units and answers the registers.
   * - ``bnv_be_rd_path``
     - Back-end read data: generation check, fill generator and fill mux,
       ``bnv_pi_rd``, slot writes and the Compare engine.
   * - ``bnv_be_wr_path``
     - Back-end write data: slot reads or zero data, ``bnv_pi_wr``.

With ``PI_EN`` cleared the two protection engines are left out and beats pass
straight through.

Units
-----

A unit's first block has the global block index ``nsi.base + LBA``. Units of
one command enter the ring in LBA order, and the ring hands them to slots in
the same order, so host transfer requests of one command leave in unit order.
Units of different commands follow each other in the ring in dispatch order.
A command takes the next command context and then one unit per cycle while
the ring has room, and the next command is taken in the cycle its
predecessor's last unit enters the ring. While every context is in use,
``o_disp_ready`` is low and commands wait in the command table's dispatch
queue, which holds up to 4,096. A command is started only once it holds a
context and its first unit is bound, so commands waiting there are never
started.

The unit flow depends on the opcode.

.. list-table::
   :header-rows: 1

   * - Command
     - Unit flow
   * - Read
     - Lookup, slot, ``o_xfer`` (``c2h``) at once, then ``TRK_READ`` or the
       fill. The DMA parks the unit's segments until ``o_avail`` reports the
       slot's first beat. Beats are written to the slot as they arrive, and
       the DMA sends them to the host behind the back-end side. The unit
       waits for ``i_sent``.
   * - Verify
     - Lookup, slot, ``TRK_READ``. Beats pass the fill mux and the PI check
       and are dropped.
   * - Compare
     - Lookup, slot, ``o_xfer`` (host to slot), ``i_placed``, then
       ``TRK_READ`` or the fill. Each beat is compared with the slot word
       read on ``o_crd`` and is never written to the slot.
   * - Write
     - Slot, ``o_xfer`` (host to slot), ``i_placed``, ``TRK_MARK``. The
       write beats are read from the slot once the tracker has answered the
       mark.
   * - Write Zeroes
     - Slot, ``TRK_MARK``, then generated zero beats.
   * - Flush
     - Slot, ``TRK_FLUSH``, back-end response.
   * - Dataset Management
     - Slot, ``o_xfer`` of the range list (``nblocks`` 0, ``first_block``
       0), ``i_placed``, ``o_dsm``, ``i_dsm_done``.

The command table writes the walker context of a Read, Compare, Write or
Dataset Management command before the command enters the dispatch queue, so
the walker holds it before the scheduler takes the command and sends its
first transfer.

A lookup mask with every block of the unit set (bits above the unit's block
count are ignored) means that no back-end read is sent. A Read or Compare
unit then has its fill generated into the read path, and a Verify unit ends
without a slot. With DULBE set for the namespace, any deallocated block ends
the unit without a slot with status Deallocated or Unwritten Logical Block
(SCT 2h, 87h).

A unit holds its slot until every one of these has happened: the back-end
response (when a request was sent), the last beat written, compared or
dropped, the protection result (when ``PI_EN``), ``i_sent`` (Read),
``i_placed`` (Compare, Write, Dataset Management), ``i_dsm_done``
(Dataset Management) and the tracker's ``TRK_FLUSH`` answer (the shutdown's
drain flush). The slot is then freed on ``o_free`` and the unit is
counted against its command. A slot is never held while its command waits
for anything else.

A unit that the walker fails is answered on ``i_xerr`` and then ends at the
DMA engine like any other unit, because the walker closes it with a bucket
segment that has ``last`` set. The unit therefore still waits for its
``i_placed`` or ``i_sent``. Its ``i_placed`` is taken like one with ``err``,
so the data placed is discarded and no back-end write, compare or Dataset
Management job follows. A Read unit's segments sent before the failure
write their data to the host once the slot has it, as the DMA engine does
for any released segment.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_disp_*``, ``o_disp_ready``
     - ``disp_t`` stream in
     - One validated command per tag, with its namespace entry
   * - ``o_done_*``, ``i_done_ready``
     - ``done_t`` stream out
     - Command end with the first error status, ``dw0`` 0
   * - ``i_alloc_*``, ``o_alloc_ready``
     - ``slot_t`` stream in
     - Free slot and its generation from the data buffer
   * - ``o_free_valid``, ``o_free_slot``
     - pulse
     - Slot freed, at most one a cycle
   * - ``o_avail_valid``, ``o_avail_slot``
     - pulse
     - First back-end or fill beat of the slot's unit taken into the read
       path, one cycle later
   * - ``o_cancel_valid``, ``o_cancel_slot``
     - pulse
     - Cancel the host transfer of a Read unit after a watchdog timeout
   * - ``o_xfer_*``, ``i_xfer_ready``
     - ``xfer_req_t`` stream out
     - One host transfer request per unit that moves host data
   * - ``i_xerr_*``
     - ``xfer_err_t`` stream in
     - Walker error for one unit. Always ready.
   * - ``i_placed_*``, ``i_sent_*``
     - ``xfer_evt_t`` streams in
     - Unit placed in the slot or sent to the host. ``i_sent`` is always
       ready. Events are matched by slot, and an event for a slot that does
       not wait for it is dropped.
   * - ``o_trk_*``, ``i_trk_ready``
     - ``trk_op_t`` stream out
     - Tracker operations. ``uid`` of a lookup is the ring index (0 to 127),
       ``uid`` of the drain flush is all ones and of any other operation 0.
   * - ``i_trk_rsp_*``, ``o_trk_rsp_ready``
     - ``trk_rsp_t`` stream in
     - Lookup answers by ``uid`` in any order, ``TRK_READ`` and
       ``TRK_MARK`` answers by slot. The drain flush's ``TRK_FLUSH``
       answer is taken by slot, and the other ``TRK_FLUSH`` answers are
       accepted and ignored.
   * - ``o_dsm_*``, ``i_dsm_ready``
     - ``dsm_job_t`` stream out
     - Dataset Management job for a placed range list
   * - ``i_dsm_done_*``
     - ``dsm_done_t`` stream in
     - Job result by slot. Always ready.
   * - ``o_bwr_*``, ``i_bwr_ready``
     - ``buf_wr_t`` stream out
     - Read and fill data into the slot. Data words from 0, metadata words
       from 128, ``last`` on the unit's final beat.
   * - ``o_brd_*``, ``i_brd_rvalid``, ``i_brd_rdata``
     - ``buf_rd_t`` stream out, data in
     - Slot reads for write data. Data must return in request order.
   * - ``o_crd_*``, ``i_crd_rvalid``, ``i_crd_rdata``
     - ``buf_rd_t`` stream out, data in
     - Slot reads for Compare. Data must return in request order.
   * - ``o_be_wdata_*``, ``i_be_wdata_ready``
     - ``be_wbeat_t`` stream out
     - Back-end write beats
   * - ``i_be_rdata_*``, ``o_be_rdata_ready``
     - ``be_rbeat_t`` stream in
     - Back-end read beats
   * - ``i_be_rsp_*``, ``o_be_rsp_ready``
     - ``be_rsp_t`` stream in
     - Back-end responses. Always ready.
   * - ``o_wd_arm_*``, ``o_wd_disarm_*``
     - pulse
     - Watchdog arm when a request is on the back-end stream, disarm on its
       response
   * - ``i_wd_timeout_*``
     - stream in
     - Watchdog timeout for a slot. Always ready.
   * - ``o_trace_*``
     - ``trace_t`` pulse
     - Slot grant (``release_evt`` 0) and release (``release_evt`` 1) with
       tag and slot. The shutdown flush reports tag 0.
   * - ``o_flush_done``
     - pulse
     - The shutdown flush has its tracker answer and its back-end response,
       which can be a late one after a watchdog timeout
   * - ``o_evt``
     - ``exc_evt_t``
     - ``stale_be_rsp`` and ``stale_be_data``, one pulse per dropped
       response or beat
   * - ``i_dma_idle``
     - level
     - The DMA engine is idle. Frees the slots of units left unplaced by a
       stop (see below).
   * - ``o_kept``
     - 128 bits
     - Slots held only by a fenced unit whose command has finished, to the
       data buffer's ``i_kept``
   * - ``o_idle``
     - level
     - No command, unit, queued operation or beat in progress. Slots set in
       ``o_kept`` do not count.

Every ready output is low while ``rst_n`` is low and can be high in the
first cycle after it rises.

Registers
---------

The scheduler answers configuration reads from 0x0140 to 0x017F one cycle
after the request, with zero where no field is defined.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x140
     - SLOT_RELEASE
     - 6:0
     - W
     - none
     - Writing a fenced slot's number frees it once its unit has finished.
       A write for a slot that is not fenced is ignored.
   * - 0x144
     - FENCED_COUNT
     - 7:0
     - RO
     - 0
     - Slots fenced after a watchdog timeout and not yet freed
   * - 0x148
     - UNITS_ISSUED
     - 31:0
     - RO
     - 0
     - Units bound to a slot since a hard reset, wrapping. A controller
       reset keeps it. The shutdown flush is not counted.
   * - 0x14C
     - SLOTS_IN_USE
     - 7:0
     - RO
     - 0
     - Slots held, fenced slots included

Back-end streams
----------------

Every request on the back-end request stream comes from the tracker. The
scheduler sees its own requests through the tracker answers and the slot and
generation they carry.

A back-end read unit arrives on ``i_be_rdata`` as consecutive beats: its
data beats (16 for each 512-byte block, 128 for a 4 KiB block) and then, when
the namespace has metadata, one metadata beat for every four 512-byte blocks
or one for a 4 KiB block, the final one marked ``last``. Beats of two units
must not interleave. Every beat of a unit must be sent, also when the
response reports an error, because the host transfer of a Read waits for
each word. The response follows the unit's last beat.

A beat is taken into the read path when its slot has a read outstanding and
its generation matches the slot's. Otherwise it is dropped and
``stale_be_data`` pulses, except for a fenced slot whose generation matches,
whose beats are dropped without an event. A response is taken when its slot
waits for a response or is fenced and the generation matches. Otherwise it
is dropped and ``stale_be_rsp`` pulses.

Write beats on ``o_be_wdata`` follow the same layout and are sent after the
tracker has answered the unit's mark, so the request is already on the
stream. Units are sent one after the other. A unit that fails its PI check
has ``poison`` set on its last beat by ``bnv_pi_wr``, and the command ends
with the check's status while the write request still stands.

Fill
~~~~

Deallocated blocks (lookup mask) and blocks that the back end flags in
``nodata`` are replaced in the read path before the PI check. A block flagged
in ``nodata`` counts as deallocated for DULBE and fails the unit with 87h.

.. list-table::
   :header-rows: 1

   * - Namespace
     - Data bytes
     - Metadata bytes
   * - DRB 010b
     - FFh
     - FFh
   * - DRB 001b or 000b, no PI
     - 00h
     - 00h
   * - DRB 001b or 000b, PI
     - 00h
     - FFh (guard FFFFh, application tag FFFFh, reference tag FFFFFFFFh)

Filled blocks are passed to ``bnv_pi_rd`` in ``skip``, so they are never
checked. "PI" in the table means the namespace's format (PI type not zero),
whatever the build. A build without ``PI_EN`` therefore fills the
metadata of a PI namespace with FFh too, because the fill is generated
ahead of the protection engines that the option removes.

Protection modes
~~~~~~~~~~~~~~~~

One context goes to the engine ahead of each unit, and the engine returns
one result per unit.

.. list-table::
   :header-rows: 1

   * - Path
     - Mode
   * - Read, Verify, Compare
     - ``PI_CHECK`` when the namespace has PI and PRCHK is not zero, else
       ``PI_PASS``
   * - Write
     - ``PI_INSERT`` when the namespace has PI and PRACT is set,
       ``PI_CHECK`` when it has PI and PRCHK is not zero, else ``PI_PASS``
   * - Write Zeroes
     - ``PI_INSERT`` when the namespace has PI and PRACT is set, else
       ``PI_PASS`` with zero metadata

The reference tag of a unit is EILBRT plus the unit's block offset within
the command. Compare skips the metadata words when PRACT is set on a PI
namespace, because the host supplies no metadata then.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Unit status
   * - Back-end response ``BE_ST_MEDIA``
     - Unrecovered Read Error (SCT 2h, 81h) for Read, Verify and Compare,
       Write Fault (SCT 2h, 80h) for Write, Write Zeroes and Flush
   * - Back-end response ``BE_ST_INTERNAL`` or any other error code
     - Internal Error (06h)
   * - Tracker answer with ``err``
     - Internal Error. A Read unit gets its fill so that the host transfer
       completes. A Write unit sends no data.
   * - ``i_placed`` with ``err``, or ``i_xerr``
     - Data Transfer Error (04h), or the walker's status
   * - PI check
     - The engine's status
   * - Compare mismatch
     - Compare Failure (SCT 2h, 85h)
   * - Deallocated block under DULBE
     - 87h
   * - ``i_dsm_done``
     - Its status

DNR is set on every status except Data Transfer Error (04h), Internal Error
(06h), 07h, 08h, Write Fault and Unrecovered Read Error.

A command ends with the first error recorded in time for any of its units.
When several units fail, which of their errors is reported is free, and a
test must accept any of them. After the first error, units of that command
that have not yet taken a slot are cancelled and never issued, while issued
units run to their end. The command end follows the last of them.

Watchdog and fencing
~~~~~~~~~~~~~~~~~~~~

The watchdog is armed when the tracker answers a ``TRK_READ`` or
``TRK_MARK`` and when the tracker takes the ``TRK_FLUSH`` of a Flush command.
The drain flush of a shutdown is armed when the tracker answers its
``TRK_FLUSH`` and only if its back-end response has not arrived yet. The
tracker holds that flush while its walker empties the table, and this wait
is no back-end time. A timeout for a slot that waits for its response fences
the slot and completes the unit with Internal Error.

* A read unit whose data has not started stops waiting for it.
* A Read unit that still waits for ``i_sent`` has its host transfer
  cancelled on ``o_cancel``. The DMA writes nothing more for the unit and
  reports it on ``i_sent`` once the writes it had already started are on the
  W channel.
* A Write or Write Zeroes unit stops waiting for its data to be taken.
* A unit whose read data has started keeps waiting for the rest of it.

The fenced slot stays allocated after its unit has finished. A later
response with the slot's generation frees it, and so does a write of its
number to SLOT_RELEASE. Neither frees it before the unit has finished,
and a Read unit finishes only with ``i_sent``, so the DMA never reads the
slot for the timed-out unit after another unit has taken it. The data buffer then moves the slot to its next
generation, so a response that arrives later still is dropped as stale.

Stop, clear and shutdown
------------------------

While ``i_ctrl.stop`` is set, commands are taken and dropped, the command
being split stops, and units in the ring are cancelled without a slot.
Because the walker and the DMA drop unfinished transfers during stop, no
unit waits for ``i_placed`` or ``i_sent`` any more. A Read unit still waits
for every beat of its back-end data, and of a fill that the read path took
before stop rose, because those beats keep writing its slot during stop.
No fill is offered to the read path during stop. A fill request not yet
taken is dropped, and so is one that a bind, a placement or a tracker
answer raises during stop, and its unit stops waiting for that data,
because nothing will write its slot from the back-end side. A Compare,
Write or Dataset Management unit that has not been placed sends nothing
further, and the tracker operations already queued at bind are still sent,
so every back-end request issued runs to its response. No ``o_done`` is sent
during stop, and a command that ends during stop is dropped. ``o_idle``
rises when nothing is left in progress.

Host reads that the DMA issued for an unplaced unit before the stop still
return, and the DMA writes their data into the unit's slot. Segments of a
Read unit that the DMA's write queue took before stop still read the unit's
slot, and the DMA's park releases the others as bit buckets, which read
nothing. A unit that waited
for ``i_placed`` or ``i_sent`` when stop rose therefore keeps its slot until
every other wait of the unit has ended and ``i_dma_idle`` has been high in a
later cycle of stop. Either a Read unit's data is then in the slot and its
``o_avail`` pulse came before, or its fill was dropped and no ``o_avail``
pulse comes, which leaves its segments parked until ``i_ctrl.clear``. Once
the DMA is idle no slot read can follow. The DMA takes no segment during
stop, so no placement write can follow either, and the data placed is
discarded with the slot. During stop a slot is handed out only to a pending drain flush, which
moves no data, so the wait is for the whole DMA engine rather than for the
reads of each slot. ``o_idle``
then rises about three cycles plus one cycle per held slot after the DMA
becomes idle.
``i_ctrl.clear`` returns the command contexts, the splitter and the ring to
their reset state. Fenced slots are kept, so the late response of a slot in
``o_kept`` is still taken after the clear and frees the slot.

An ``i_ctrl.flush`` pulse binds the next free slot to a flush with ``drain``
set, ahead of any queued unit. Its ``TRK_FLUSH`` carries namespace 0 and
zero in every other unit field (block index, count, format, FUA and
DEAC). The tracker holds the ``TRK_FLUSH`` until its walker has retired
every entry, then puts the ``BE_FLUSH`` on the stream, and answers once
DRAM has acknowledged the write-back of every dirty bitmap line. The slot
is freed and ``o_flush_done`` pulses once both the back-end response and
the tracker's answer have arrived, in either order, so SHST reaches 10b
with the bitmap clean in DRAM.

When something fails, the drain flush ends as follows.

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Back-end response with an error status
     - Taken like an OKAY response, and the shutdown completes. Nothing
       reports the status, because the flush belongs to no command and
       the back end is your own FTL, which knows that its flush failed.
   * - No back-end response within WD_TIMEOUT of the tracker's answer
     - The watchdog fences the slot and raises ``be_timeout``, and
       ``o_flush_done`` does not pulse, so SHST stays 01b. The slot is kept
       as for a command's unit and does not hold ``o_idle``. A late
       response frees it and pulses ``o_flush_done`` then. SLOT_RELEASE
       frees it without the pulse, and so does a late response after
       ``i_ctrl.clear``.
   * - A bitmap line write answered SLVERR or DECERR
     - The tracker sends it again. A write that fails every attempt is
       given up and counts as landed (see Allocation tracker, Bitmap DRAM
       errors), so the answer still comes, without ``err``. SHST reaches
       10b with CSTS.CFS set (see Allocation tracker, Resets and shutdown
       during a format).
   * - CC.EN cleared before ``o_flush_done``
     - Stop does not end either wait. The tracker keeps running during
       stop, so both answers arrive, the slot is freed and ``o_idle``
       rises as for any unit. A fenced drain slot is kept, so ``o_idle``
       rises without its late response.

The wait for the tracker's answer has no timer of its own. It ends within
the tracker's bound on a line write, which lands or is given up after at
most ``RETRIES`` + 1 attempts, as long as DRAM answers every write.

Abort and SQ deletion
---------------------

``bnv_sched_ctl`` keeps, for every command context, the SQ number and a
*started* bit that is set when the first unit of the command is bound to a
slot. A command with no unit bound yet has sent nothing to the tracker's
request stream, the back end or the host data path, and it can be
cancelled. The command table drives the cancel port.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_cancel_valid``, ``i_cancel``
     - ``cancel_req_t`` pulse, always taken
     - Cancel one command by tag (``by_sq`` 0) or every command of one SQ
       (``by_sq`` 1), with the status to end with (07h or 08h)
   * - ``o_cancel_rsp_valid``, ``o_cancel_rsp``
     - pulse, ``cancel_rsp_e``
     - Answer to a request by tag, three cycles after it: ``CANCEL_DONE``,
       ``CANCEL_STARTED`` or ``CANCEL_ABSENT``
   * - ``i_sq_enabled``
     - 129 bits
     - A command taken for an SQ whose bit is clear is cancelled with 08h

A request is registered in its first cycle, where it is also compared with
the command on ``disp``. In the second cycle it is applied to the live
contexts that it matches: the one context with the tag, or every context of
the SQ taken before the request was registered. A context that matches, is
not started and has not been cancelled before gets its error flag set and
its status replaced by the request's status. A context whose command end is
already queued for ``o_done`` is left alone and counts as absent. An end is
queued in the cycle after its last unit is counted, which can be a few
cycles before it is presented, so an Abort or an SQ deletion that arrives in
that window finds the command ended with its own status. The cancel mask
is ORed into the error flags that the lookahead reads in the same cycle, so
a unit of the command cannot be bound in the cycle the cancel is applied.
The units of a cancelled command still in the ring are dropped as they reach
the head, like the units that follow an error, and the command end follows
with the cancel status once its unit count is zero.

A request by tag that finds the command on ``disp`` but not yet taken answers
``CANCEL_DONE`` and is kept until the command is taken, which creates its
context already cancelled. ``CANCEL_STARTED`` is answered for a started
command and for one that was cancelled before. A request by SQ gets no
answer. Commands of the SQ taken after it are caught by ``i_sq_enabled``.
A request by SQ for an SQ whose ``i_sq_enabled`` bit has not been high since
the previous request for it changes nothing, because every command of the SQ
taken since then was cancelled when it was taken. Its status is then not
taken either, so every command cancelled by an SQ deletion ends with the
status of the first request that reached it.

Ordering
--------

* Two units of different commands on the same blocks are ordered by the
  tracker, which puts their requests on the back-end stream. The scheduler
  gives no order between commands.
* Lookups and host transfer requests of one command leave in LBA order.
  ``TRK_READ`` and ``TRK_MARK`` of placed units leave in placement order.
* Responses, placements and sends can arrive in any order across slots.
* A slot is freed only after every event of its unit, so a late event for a
  freed slot can only meet a new unit through a stale generation, which is
  dropped.
* A watchdog timeout and the late response of the same slot can meet the
  unit's host write in any order. The slot is freed only after both the
  response (or SLOT_RELEASE) and ``i_sent``.
* A grant and a release never share a cycle on the trace port. A grant is
  held back one cycle when a release is due.

Limits
------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Command contexts
     - ``CONTEXTS``, 256 by default
   * - Units looked up ahead of a slot
     - ``SLOTS``, 128 by default
   * - Units bound per cycle
     - 1, held back one cycle by a slot release
   * - Beats per cycle on every data path
     - 1

Size parameters
---------------

The unit's sizes are parameters whose defaults are the full sizes. The
reduced values are used for the unit-by-unit layout, and every port keeps
its full width at any size.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - What follows it
   * - ``QUEUES``
     - ``NUM_QUEUES`` (129)
     - SQ deletion epochs, statuses and armed flags
   * - ``SLOTS``
     - ``NUM_SLOTS`` (128)
     - Slot state and picks, slot status, slot tag RAM, the unit context
       RAMs of both data paths and the tracker port, and the lookahead ring
       with its lookup masks
   * - ``CONTEXTS``
     - ``CTX_NUM`` (256)
     - Context flags, Abort tag match, Dataset Management RAM, the three
       count RAMs and the end FIFO

``SLOTS`` and ``CONTEXTS`` must be powers of two from 2 up to their
defaults, and ``QUEUES`` must be from 1 up to its default. Any other value
stops elaboration with an error. At a reduced size the unit ignores the
index bits at and above the size on its inputs (slot, SQID and lookup unit
number), and concurrent assertions check that every such index stays below
the size. The ``o_kept`` bits at and above ``SLOTS`` are zero. A
``SLOT_RELEASE`` write uses only the low bits of its slot number.
