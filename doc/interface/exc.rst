Exception path
==============

The exception path (``bnv_exc``) collects what goes wrong in the block and
tells firmware about it. It keeps an error log of every error completion,
turns the event pulses of the other units into sticky status bits with an
interrupt, holds the controller fatal status (CSTS.CFS), and runs the
back-end timeout watchdog for the 128 slots.

It is built from ``bnv_exc_errlog`` (the log FIFO) and ``bnv_exc_wdog``
(the watchdog). Its registers sit at 0x0180 to 0x01BF of the firmware
port and are reached over the configuration bus. A read is answered in the
cycle after the request.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x180
     - WD_TIMEOUT
     - 31:0
     - RW
     - 0x0100_0000
     - Back-end timeout in cycles. 0 disables the watchdog.
   * - 0x184
     - ERRLOG_COUNT
     - 4:0
     - RO
     - 0
     - Records in the log (0 to 16)
   * -
     -
     - 31
     - W1C
     - 0
     - Overflow. Set when a record arrives with the log full.
   * - 0x188
     - ERRLOG_W0
     - 7:0, 31:16
     - RO
     - 0
     - SQID and CID of the oldest record
   * -
     -
     - 15:8
     - RO
     - 0
     - INDEX, the CQ number or MSI-X vector of a posted-write record
   * - 0x18C
     - ERRLOG_W1
     - 7:0
     - RO
     - 0
     - SC of the oldest record
   * -
     -
     - 10:8
     - RO
     - 0
     - SCT
   * -
     -
     - 14, 15
     - RO
     - 0
     - M, DNR
   * -
     -
     - 20:16
     - RO
     - 0
     - Namespace index (NSID − 1)
   * -
     -
     - 25:24
     - RO
     - 0
     - KIND. 0 for a command record, 1 data write, 2 CQE write, 3 MSI-X
       write for a posted-write record
   * - 0x190
     - ERRLOG_LBA_LO
     - 31:0
     - RO
     - 0
     - LBA of the oldest record, bits 31:0, or the host address of a
       failed data write
   * - 0x194
     - ERRLOG_LBA_HI
     - 31:0
     - RO
     - 0
     - LBA bits 63:32
   * - 0x198
     - ERRLOG_POP
     - 31:0
     - W
     - 
     - Any write drops the oldest record. Ignored when the log is empty.
   * - 0x19C
     - EVENT_STATUS
     - 9:0
     - W1C
     - 0
     - One sticky bit per event, listed below
   * - 0x1A0
     - EVENT_ENABLE
     - 9:0
     - RW
     - 0
     - Interrupt enable per EVENT_STATUS bit
   * - 0x1A4
     - EVENT_COUNT
     - 31:0
     - RO
     - 0
     - Count of every event pulse, saturating at 0xFFFF_FFFF

The record fields read as zero while the log is empty. Other offsets in the
range read as zero and ignore writes.

.. list-table:: Event bits
   :header-rows: 1

   * - Bit
     - Event
     - Source
   * - 0
     - ``be_timeout``
     - Set by the exception path itself when a watchdog report is taken,
       ORed with the scheduler's pulse of the same name
   * - 1
     - ``dram_err``
     - Allocation tracker, DRAM AXI error response
   * - 2
     - ``host_fetch_err``
     - Host AXI error on an SQE fetch or a list fetch with no command to
       name. Sets CFS.
   * - 3
     - ``host_wr_err``
     - Host AXI error on a posted write. Sets CFS.
   * - 4
     - ``stale_dram_rsp``
     - DRAM response with nothing outstanding
   * - 5
     - ``stale_host_rsp``
     - Host response with nothing outstanding
   * - 6
     - ``stale_be_data``
     - Back-end read beat for a slot or generation with nothing outstanding
   * - 7
     - ``stale_be_rsp``
     - Back-end response for a slot or generation with nothing outstanding
   * - 8
     - ``inv_cq_db``
     - Invalid CQ head doorbell, including one that BAR0 rejects
   * - 9
     - ``inv_sq_db``
     - Invalid SQ tail doorbell, including one that BAR0 rejects

Error log
---------

The log is a 16-entry FIFO of ``err_rec_t``. ``o_err_ready`` is high in
every cycle after reset, so the command path is never held. A record that
arrives while the log is full overwrites the oldest one and sets the
overflow bit, so the log always holds the newest 16. To read the log,
repeat while ERRLOG_COUNT is not zero: read ERRLOG_W0 to ERRLOG_LBA_HI,
then write ERRLOG_POP. A pop and a record in the same cycle are both
applied. The log keeps its contents across a controller reset.

Every error completion of the command table gives one record, with KIND
and INDEX zero. A host AXI error response on a posted write
(``host_wr_err``) also gives one, because firmware needs it to explain
CSTS.CFS and to learn whether a completion may have been lost. The DMA
engine keeps the kind and source of every write burst until its response
(``i_wr_err_id``), so the record names the write that failed.

.. list-table:: Posted-write error record
   :header-rows: 1

   * - Field
     - Data write
     - CQE write
     - MSI-X write
   * - KIND
     - 1
     - 2
     - 3
   * - SQID
     - FFh, which no queue uses
     - SQID field of the CQE
     - FFh
   * - CID
     - FFFFh
     - CID field of the CQE
     - FFFFh
   * - INDEX
     - 0
     - CQ number
     - Vector
   * - LBA
     - Host address of the failed burst, rounded down to 32 bytes
     - 0
     - 0
   * - SCT, SC, DNR, M, namespace index
     - 0, Data Transfer Error (04h), 0, 0, 0
     - 0, 04h, 0, 0, 0
     - 0, 04h, 0, 0, 0

A data burst starts at its segment's address or at a 512-byte host
boundary, so the address names the failed part of the transfer to within
one burst. A data write does not name its command, because the write
path holds only the command's tag, and the tag can be released and reused
before the write's response returns.

Note that two fields changed from earlier versions of this block, which gave
FFh, FFFFh and an LBA of zero in every posted-write record. A CQE record now
carries the SQID and CID of the completion that was lost, and a data record
carries the burst address in the LBA words. Read KIND, not SQID, to tell a
posted-write record from a command record. The other fields keep their
meaning.

The record enters the log in the cycle after the ``host_wr_err`` pulse
unless a command record enters in that cycle, in which case it waits until
the first cycle without one. Errors that arrive while it waits give no
further record, and the waiting record keeps the first error's fields.

Events and interrupt
--------------------

Each cycle, the event pulses of all units are ORed bit by bit (at the top
level) and set the matching EVENT_STATUS bits. A pulse in the same cycle
as a write that clears its bit leaves the bit set. EVENT_COUNT adds the
number of bits set in each cycle, two cycles later.

``o_irq`` is high when the log is not empty or when any EVENT_STATUS bit is
set with its enable. It is registered, so it follows a change by one
cycle. The register file copies it into its own IRQ_STATUS bit 3.

``o_cfs`` is set by ``host_wr_err`` or ``host_fetch_err`` and cleared by a
hard reset or by the controller reset pulse (``ctrl.clear``). When a pulse
and ``ctrl.clear`` meet in one cycle, the clear wins, because the reset
completes the controller's recovery.

Watchdog
--------

The scheduler arms a slot on ``i_wd_arm_*`` when it issues a back-end
request and disarms it on ``i_wd_disarm_*`` when the response arrives. An
arm stores the value of a free-running 32-bit cycle counter for the slot.
A scanner visits one slot per cycle, so every slot is checked every 128
cycles. An armed slot whose age (counter minus start, modulo 2^32) is
greater than WD_TIMEOUT is reported on ``o_wd_timeout_*`` and disarmed
when the report is taken. ``o_wd_timeout_valid`` for a slot therefore
rises between WD_TIMEOUT + 3 and WD_TIMEOUT + 130 cycles after the cycle
of its arm, when no other report is waiting.

One report is held at a time. While it waits for ``i_wd_timeout_ready``,
other expired slots are passed over and found again on a later pass. A
report, once raised, is never withdrawn. If its slot is disarmed while the
report waits, the report still goes out, and the scheduler must ignore a
timeout for a slot with nothing outstanding.

.. list-table:: Requests that meet on one slot
   :header-rows: 1

   * - Case
     - Outcome
   * - Arm and disarm in one cycle
     - The arm wins and the slot is armed.
   * - Arm or disarm while the scanner holds the slot
     - The scan result is dropped, and the slot is checked on the next pass.
   * - Arm of the reported slot before the report is taken
     - The report goes out and the new arm stays.
   * - Controller reset pulse
     - Every slot is disarmed. A waiting report still goes out.

Setting WD_TIMEOUT to 0 stops new reports. Ages are kept modulo 2^32, so a
slot left armed for more than 2^32 cycles with the watchdog disabled can
look young again when it is enabled.
