Register file and doorbells
===========================

The register file (``bnv_regs``) is the block's face to the host and to
firmware. It decodes BAR0, holds the NVMe controller registers, turns
doorbell writes into ``db_t`` streams, passes MSI-X table and PBA accesses
to the completion engine, and sequences controller enable, disable and
shutdown through ``ctrl_t``. On the firmware side it serves an AXI4-Lite
port with its own registers and the admin mailbox, and turns every other
firmware access into a configuration bus transfer.

It is built from ``bnv_regs_bar0`` (BAR0 slave, controller registers,
doorbells), ``bnv_ctrl_fsm`` (controller state), ``bnv_regs_fw``
(firmware port) and ``bnv_mailbox`` (admin FIFOs).

BAR0
----

BAR0 is an AXI4 slave with 64-bit data and a 14-bit byte address. One write
burst and one read burst can be in progress at a time, each handled beat by
beat. INCR and FIXED bursts are supported, and a WRAP burst is treated as
INCR. Any ID is accepted and echoed. Every response is OKAY. Reads of
unmapped addresses return zero and writes to them are ignored.

A 32-bit register can be written with the strobes of its own half of the
64-bit word, and byte strobes are honoured within it. A read always returns
the whole 64-bit word that holds the address.

.. list-table:: Controller registers
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x00
     - CAP
     - 63:0
     - RO
     - 0x0000_0020_1403_FFFF, or 0x0000_0020_1401_FFFF when ``WRR_EN`` is 0
     - MQES 0xFFFF, CQR 1, AMS bit 17 set only when ``WRR_EN``, TO 0x14,
       DSTRD 0, NSSRS 0, CSS bit 37 (NVM command set), MPSMIN 0, MPSMAX 0
   * - 0x08
     - VS
     - 31:0
     - RO
     - 0x0002_0000
     - NVMe 2.0
   * - 0x0C
     - INTMS
     - 31:0
     - W1S
     - 0
     - Writing 1 sets a mask bit. Reads return the mask. MSI-X ignores it.
   * - 0x10
     - INTMC
     - 31:0
     - W1C
     - 0
     - Writing 1 clears a mask bit. Reads return the mask.
   * - 0x14
     - CC
     - 0
     - RW
     - 0
     - EN
   * -
     -
     - 6:4, 10:7
     - RW
     - 0
     - CSS, MPS. Held while EN is 1.
   * -
     -
     - 13:11
     - RW
     - 0
     - AMS. 001b is stored only when ``WRR_EN`` is set, and any other value
       than 001b is stored as 000b. Held while EN is 1. While it holds 001b,
       ``o_ams_wrr`` is high and the arbiter runs weighted round robin with
       an urgent class, whatever ARB.WRR holds.
   * -
     -
     - 15:14
     - RW
     - 0
     - SHN
   * -
     -
     - 19:16, 23:20
     - RW
     - 0
     - IOSQES, IOCQES. Stored only, firmware defines the I/O entry sizes.
   * - 0x1C
     - CSTS
     - 0
     - RO
     - 0
     - RDY, set by firmware and cleared by the controller reset
   * -
     -
     - 1
     - RO
     - 0
     - CFS, set while the exception path reports a controller fatal status
       or the allocation tracker is in its fatal state
   * -
     -
     - 3:2
     - RO
     - 0
     - SHST (00b normal, 01b occurring, 10b complete)
   * - 0x24
     - AQA
     - 11:0, 27:16
     - RW
     - 0
     - ASQS, ACQS (0-based)
   * - 0x28
     - ASQ
     - 63:12
     - RW
     - 0
     - Admin SQ base. Bits 11:0 read as zero.
   * - 0x30
     - ACQ
     - 63:12
     - RW
     - 0
     - Admin CQ base. Bits 11:0 read as zero.

Doorbells
~~~~~~~~~

Queue ``y`` has its SQ tail doorbell at 0x1000 + 8y and its CQ head
doorbell at 0x1004 + 8y, so one 64-bit beat carries both doorbells of one
queue. A doorbell counts as written when any strobe of its 32-bit half is
set. Bits 15:0 become the ``value`` of a ``db_t`` with ``qid`` = y, on
``o_sqdb`` for an SQ tail and on ``o_cqdb`` for a CQ head. Doorbells read
as zero.

A doorbell write with y above 128 while CSTS.RDY is set is ignored and
reported as an invalid doorbell. The report is a ``db_t`` with ``qid`` =
0xFF and ``value`` 0 on the doorbell's own stream. The arbiter counts it as
an invalid SQ doorbell event and the completion engine as an invalid CQ
doorbell event, as they do for any queue number above 128.

A doorbell write while CSTS.RDY is clear, or while a disable is in progress
(``ctrl.stop`` high, from the CC write that clears EN until RDY clears), is
discarded. It is not forwarded and not reported, so it raises no
asynchronous event. Doorbells still in the two doorbell queues when
``ctrl.clear`` pulses are discarded as well, and so are those the arbiter and
the completion engine hold at that time. None of them reaches a queue after
the controller is enabled again.

Doorbells leave in BAR0 write order within each stream. The two streams are
independent, so an SQ doorbell written after a CQ doorbell may reach its
unit first. Each stream has a two-entry queue, and the W channel stalls on a
doorbell beat while either queue is full.

MSI-X table and PBA
~~~~~~~~~~~~~~~~~~~

Every beat addressed to 0x2000 to 0x3FFF becomes one ``msix_acc_t`` on
``o_msix`` with ``addr`` = BAR0 address − 0x2000, rounded down to the
64-bit word, and the beat's data and strobes. A read beat waits for
``i_msix_rvalid`` and returns ``i_msix_rdata``. The write response of a
burst that touched the table is sent only after its last MSI-X access has
been accepted, so a read issued after the response always sees the write.

Firmware port
-------------

Firmware reaches the block through an AXI4-Lite slave with 32-bit data and
a 16-bit byte address. One transaction is served at a time, and a write
waiting for both AW and W goes ahead of a read. Every write must set all
four strobes. A write with any strobe clear changes nothing and gets
SLVERR.

Addresses 0x0000 to 0x00FF are served by the register file itself, with
unmapped ones reading as zero. Every other address is passed to the
configuration bus as described below.

.. list-table:: Register file firmware registers
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - FW_ID
     - 31:0
     - RO
     - 0x424E_5631
     - Block identifier
   * - 0x004
     - FW_CTRL
     - 0
     - W1
     - 0
     - SET_RDY. Sets CSTS.RDY. Ignored unless CC.EN is 1 and no disable
       is in progress. Written while the admin queues are being forwarded,
       it takes effect when the forwarding ends.
   * -
     -
     - 1
     - W1
     - 0
     - CLR_RDY. Clears CSTS.RDY. Wins over SET_RDY in the same write.
   * - 0x008
     - FW_STATUS
     - 0
     - RO
     - 0
     - CC.EN as last written by the host
   * -
     -
     - 1
     - RO
     - 0
     - CSTS.RDY
   * -
     -
     - 2
     - RO
     - 0
     - Stop in progress (``ctrl.stop``)
   * -
     -
     - 3
     - RO
     - 0
     - Shutdown in progress (SHST 01b)
   * -
     -
     - 5:4
     - RO
     - 0
     - CSTS.SHST
   * -
     -
     - 6
     - RO
     - 0
     - CSTS.CFS
   * - 0x00C
     - IRQ_STATUS
     - 0
     - W1C
     - 0
     - Admin SQE waiting. Set each time an SQE enters the mailbox.
   * -
     -
     - 1
     - W1C
     - 0
     - CC.EN changed. Set by a host CC write that changes EN.
   * -
     -
     - 2
     - W1C
     - 0
     - Shutdown requested. Set by a host CC write that sets SHN while EN is 1.
   * -
     -
     - 3
     - RO
     - 0
     - Exception path interrupt, a level copy of its ``o_irq``
   * - 0x010
     - IRQ_ENABLE
     - 3:0
     - RW
     - 0
     - One enable per IRQ_STATUS bit
   * - 0x020
     - MBOX_SQ_COUNT
     - 2:0
     - RO
     - 0
     - Admin SQEs waiting (0 to 4)
   * - 0x024
     - MBOX_SQ_POP
     - 31:0
     - W
     - 
     - Any write drops the head SQE. Ignored when the mailbox is empty.
   * - 0x040 + 4d
     - MBOX_SQ_DATA[d]
     - 31:0
     - RO
     - 0
     - Dword d (0 to 15) of the head SQE, zero when empty
   * - 0x080
     - MBOX_CQ_DW0
     - 31:0
     - RW
     - 0
     - DW0 of the next admin completion
   * - 0x084
     - MBOX_CQ_DW1
     - 31:0
     - RW
     - 0
     - DW1 of the next admin completion
   * - 0x088
     - MBOX_CQ_DW3
     - 31:0
     - RW
     - 0
     - CID 15:0, SC 24:17, SCT 27:25, M 30, DNR 31, as in CQE DW3
   * - 0x08C
     - MBOX_CQ_PUSH
     - 31:0
     - W
     - 
     - Any write queues an ``acpl_t`` from the three staging words. Ignored
       when MBOX_CQ_SPACE is 0.
   * - 0x090
     - MBOX_CQ_SPACE
     - 2:0
     - RO
     - 4
     - Free entries in the admin completion queue

``o_fw_irq`` is the OR of IRQ_STATUS and IRQ_ENABLE bit by bit, registered,
so it follows a status change by one cycle.

Admin mailbox
~~~~~~~~~~~~~

Admin SQEs from the arbiter enter a four-entry FIFO, and ``o_asqe_ready``
is low while it is full. Each pop pulses ``o_mbox_pop`` for one cycle, which
gives the arbiter back one mailbox credit. Firmware serves them like this:

1. Write 1 to IRQ_STATUS bit 0.
2. While MBOX_SQ_COUNT is not zero, read MBOX_SQ_DATA, then write
   MBOX_SQ_POP.

Clearing the status bit before draining avoids losing the interrupt of an
SQE that arrives during the drain. The staging words keep their values
after a push, so you only rewrite the ones that change. Admin completions
leave on ``o_acpl`` in push order, and the completion engine writes them to
CQ 0. Both mailbox FIFOs are emptied by the controller reset pulse
(``ctrl.clear``) and by a hard reset. The staging words are cleared only by
a hard reset.

Configuration bus
~~~~~~~~~~~~~~~~~

A firmware write at 0x0100 or above is sent as one ``o_cfg_wr_valid`` cycle
with the word address and data. The owning unit may refuse the write by
asserting ``i_cfg_wr_refused`` in that same cycle, and the write is then
answered SLVERR, otherwise OKAY. The response comes no earlier than the
cycle after the bus write. Only the namespace table refuses writes, those to
the entry of a namespace under format (see the tracker's Namespace
attributes). A firmware read at
0x0100 or above is sent as one ``o_cfg_rd_valid`` cycle. The owning unit
must answer with ``i_cfg_rd_valid`` one to 16 cycles later. Without an
answer in 16 cycles the read returns zero with SLVERR. An answer after that
is a protocol fault and is flagged by an assertion.

The register file also writes the admin queue entries on the bus when the
host sets CC.EN, as the next section describes. Those writes go first, so a
firmware write waits at most eight cycles. When firmware writes a table
entry that is being forwarded at the same time, the later bus write wins,
so do not touch entry 0 of the SQ and CQ tables while CC.EN is being set.

Controller state
----------------

``o_ctrl`` follows the host's CC writes and firmware's FW_CTRL writes as
below. ``i_idle`` is sampled through a register, and a wait for idle ends
no earlier than three cycles after the wait begins, so a unit that starts
work in the cycle that ``stop`` or ``shutdown`` rises is seen.

Enable
~~~~~~

When CC.EN goes from 0 to 1, the register file writes eight words on the
configuration bus, one a cycle, in this order:

.. list-table::
   :header-rows: 1

   * - Address
     - Data
   * - 0x2000
     - ACQ bits 31:12, low bits zero
   * - 0x2004
     - ACQ bits 63:32
   * - 0x2008
     - AQA.ACQS in bits 11:0, IV 0, IEN 1 (bit 24)
   * - 0x200C
     - 1 (ENABLE)
   * - 0x1000
     - ASQ bits 31:12, low bits zero
   * - 0x1004
     - ASQ bits 63:32
   * - 0x1008
     - AQA.ASQS in bits 11:0, CQID 0, PRIO 00b
   * - 0x100C
     - 1 (ENABLE)

``ctrl.enable`` rises in the cycle in which the last word is on the bus,
and IRQ_STATUS bit 1 is set by the CC write itself. The arbitration
mechanism needs no forwarding, because ``o_ams_wrr`` follows CC.AMS, which
cannot change while EN is 1. Firmware then configures what it needs and
writes FW_CTRL.SET_RDY, which sets CSTS.RDY and ``ctrl.ready``. Doorbells
are accepted only from then on.

Disable
~~~~~~~

When CC.EN goes from 1 to 0, ``ctrl.enable`` falls and ``ctrl.stop``
rises. Once ``i_idle`` has been seen high, ``ctrl.clear`` is high for one
cycle together with ``stop``. In the next cycle ``stop`` falls and
CSTS.RDY clears. If ``stop`` rises in cycle S and ``i_idle`` is high from
cycle T on, RDY is clear from cycle max(T + 3, S + 5). Doorbells written
while ``stop`` is high are discarded. CSTS.CFS keeps whatever the
exception path reports, and the exception path clears it on the same
``ctrl.clear``. The allocation tracker's fatal state is not cleared by it
(see Allocation tracker, Bitmap DRAM errors). IRQ_STATUS bit 1 is set by the
CC write.

If the host sets CC.EN again before the sequence ends, the new enable starts
once the controller is disabled. A CC.EN clear during the admin forwarding
takes effect once the eight words are sent.

Shutdown
~~~~~~~~

A CC write with SHN not zero while CC.EN is 1 requests a shutdown and sets
IRQ_STATUS bit 2. Normal and abrupt shutdown are handled alike. Once the
controller is enabled (forwarding done), ``ctrl.shutdown`` rises and SHST
becomes 01b. When ``i_idle`` is seen high, ``ctrl.flush`` is pulsed for one
cycle. The next ``i_flush_done`` pulse sets SHST to 10b. ``ctrl.shutdown``
and SHST 10b stay until a controller reset, because a new SHN write does not
restart a finished shutdown. RDY is not changed by the shutdown.

The scheduler pulses ``i_flush_done`` once the back end has answered the
drain flush and the tracker has written the bitmap back (see Back-end
scheduler, Stop, clear and shutdown). A back-end error status on the drain
flush is reported nowhere, and SHST still reaches 10b, because the back end
is your own FTL, which knows that its flush failed. When the watchdog times
out the drain flush, the ``be_timeout`` event is raised and SHST stays 01b
until the late response arrives.

Clearing CC.EN during a shutdown runs the disable sequence. The shutdown
stops where it is, and SHST returns to 00b with ``ctrl.clear``. A drain
flush in flight still completes during the stop, so SHST can read 10b for a
few cycles before RDY clears, and it reads 00b once RDY is clear. A SHN
write while CC.EN is 0 is stored but starts nothing.

Resets
------

A hard reset (``rst_n`` low) returns every register above to its reset
value and empties every queue. While it is asserted, every ready and valid
output of the unit is low. In the first cycle after it, the BAR0 and
firmware ports and ``o_asqe_ready`` are ready. A BAR0 or firmware transaction cut by the reset is lost, and the
master must not expect its response.

A controller reset (CC.EN cleared) keeps every BAR0 and firmware register
except CSTS.RDY and SHST, and empties the mailbox and the doorbell queues.

Meeting requests
----------------

These are the cases where two requests meet on one register or resource.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - BAR0 read and write bursts at the same time
     - Served in parallel. A read beat sees every write beat accepted
       before it. The order of a read and a write that overlap in time is
       free.
   * - BAR0 read and write both need ``o_msix`` in one cycle
     - The write beat goes first.
   * - SQ and CQ doorbells of one 64-bit beat
     - Both leave in the same cycle when both streams are ready.
   * - Firmware write and admin queue forwarding on the bus
     - Forwarding first, then the firmware write.
   * - SET_RDY and CLR_RDY in one write
     - CLR_RDY wins.
   * - IRQ_STATUS clear and a new event in one cycle
     - The event wins, and the bit stays set.
   * - MBOX_CQ_PUSH with no space
     - Dropped. Check MBOX_CQ_SPACE first.
   * - Doorbell written before the CC write that clears EN
     - Delivered if its unit takes it before ``ctrl.stop`` rises. The
       arbiter and the completion engine discard doorbells that reach them
       while ``ctrl.stop`` is high or ``ctrl.ready`` is low.
