Completion engine
=================

The completion engine (``bnv_cpl_engine``) owns the 129 completion queues
and the 129 MSI-X vectors. It turns each completion from the command table
or from firmware into a 16-byte CQE, writes it at the CQ tail through the
DMA engine's posted-write queue, and then sends the MSI-X message of the
CQ's vector when interrupt coalescing lets it. It also grants CQ entries to
the SQ arbiter before each fetch, so a CQ never overflows, and it checks CQ
head doorbells.

The engine is built from four blocks: ``bnv_cq_state`` (CQ table,
reservations, head doorbells), ``bnv_cqe_build`` (the three-stage CQE
pipeline), ``bnv_coalesce`` (aggregation counters and timer) and
``bnv_msix_table`` (MSI-X table, pending bits and message reads). CQE writes
and messages leave through one four-entry FIFO in the order they were
produced.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_cpl_*``, ``o_cpl_ready``
     - ``cpl_t`` stream in
     - I/O completion (SQID, CID, status, DW0)
   * - ``i_acpl_*``, ``o_acpl_ready``
     - ``acpl_t`` stream in
     - Admin completion from firmware, always SQ 0 and CQ 0
   * - ``i_sqhead_*``, ``o_sqhead_ready``
     - ``sq_head_t`` stream in
     - New SQ head for the SQHD field. Always ready.
   * - ``i_sq_enabled``
     - level, 129 bits
     - ENABLE bit of every SQ, from the arbiter. A rising bit sets the SQ's
       head to 0.
   * - ``i_cqres_*``, ``o_cqres_ready``
     - ``cq_res_t`` stream in
     - Reservation request (CQ number, count of one to eight)
   * - ``o_cqres_rsp_valid``, ``o_cqres_rsp_grant``
     - pulse, 4 bits
     - One answer per request, in request order
   * - ``i_cqdb_*``, ``o_cqdb_ready``
     - ``db_t`` stream in
     - CQ head doorbell (queue number, new head)
   * - ``i_msix_*``, ``o_msix_ready``
     - ``msix_acc_t`` stream in
     - BAR0 access to the MSI-X table or PBA, one 64-bit beat
   * - ``o_msix_rvalid``, ``o_msix_rdata``
     - pulse, 64 bits
     - Read data, one pulse per read access. Writes get no answer.
   * - ``i_msix_enable``, ``i_func_mask``
     - level
     - MSI-X Enable and Function Mask
   * - ``o_cplwr_*``, ``i_cplwr_ready``
     - ``cpl_wr_t`` stream out
     - CQE write (``msix`` 0, 16 bytes) or MSI-X message (``msix`` 1, 4 bytes
       in data bits 31:0). ``index`` is the CQ number of a CQE or the vector
       of a message.
   * - ``o_evt``
     - ``exc_evt_t``
     - ``inv_cq_db`` pulses once for each invalid head doorbell
   * - ``o_idle``
     - level
     - No completion, message or doorbell in progress and the output FIFO
       empty

Every ready output is low while ``rst_n`` is low and can be high in the
first cycle after it rises.

Registers
---------

These registers are on the firmware configuration bus. Reads of any address
from 0x01C0 to 0x01FF and from 0x2000 to 0x2FFF are answered by this unit,
with zero where no field is defined. The engine also snoops writes to the SQ
table word at 0x1000 + 16 × *y* + 8 (bits 23:16, the CQ of SQ *y*) for *y*
from 0 to 128, and does not answer reads there.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x1C0
     - THR
     - 7:0
     - RW
     - 0
     - Aggregation threshold, a 0-based count of CQEs
   * - 0x1C0
     - TIME
     - 15:8
     - RW
     - 0
     - Aggregation time in 100 µs steps (57,500 cycles). 0 turns time
       aggregation off.
   * - 0x1C4 + 4 × *w*
     - DIS
     - 31:0
     - RW
     - 0
     - Coalescing disable of vector 32 × *w* + *b* in bit *b*, for *w* from
       0 to 4. Bit 0 of 0x1C4 (vector 0) reads as 1 and ignores writes.
   * - 0x2000 + 16 × *y*
     - BASE_LO
     - 31:12
     - RW
     - none
     - CQ base address, bits 31:12. Bits 11:0 read as zero, because a
       contiguous CQ starts on a 4 KiB page.
   * - 0x2004 + 16 × *y*
     - BASE_HI
     - 31:0
     - RW
     - none
     - CQ base address, bits 63:32
   * - 0x2008 + 16 × *y*
     - SIZE
     - 15:0
     - RW
     - 0
     - Number of entries less one
   * - 0x2008 + 16 × *y*
     - IV
     - 23:16
     - RW
     - 0
     - MSI-X vector. A value above 128 sends no message.
   * - 0x2008 + 16 × *y*
     - IEN
     - 24
     - RW
     - 0
     - Interrupts enabled
   * - 0x200C + 16 × *y*
     - ENABLE
     - 0
     - RW
     - 0
     - Writing 1 to a disabled CQ enables it with tail 0, head 0, phase 1
       and SIZE free entries. Writing 1 to an enabled CQ has no effect.
       Writing 0 disables it.
   * - 0x200C + 16 × *y*
     - TAIL
     - 31:16
     - RO
     - 0
     - Slot of the next CQE

The CQ table holds entries *y* = 0 to 128. The register file writes entry 0
from AQA and ACQ when CC.EN is set. You must write BASE and SIZE only while
the CQ is disabled. A write to the CQ table takes effect two cycles after
it is on the bus, and writes take effect in bus order. A read is answered
three cycles after the request, or one cycle later for each table write
that reads the RAM in the cycle the read would. The base has no reset
value. SIZE, IV, IEN and TAIL read as their reset values until they are
written (TAIL by the first CQE after the CQ is enabled).

MSI-X table and PBA
~~~~~~~~~~~~~~~~~~~

The port address is the BAR0 address less 0x2000. Bits 2:0 of the address
are ignored and the 64-bit beat is selected by bit 3.

.. list-table::
   :header-rows: 1

   * - Port address
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000 + 16 × *v*
     - 63:0
     - RW
     - none
     - Message address. Bits 1:0 read as zero.
   * - 0x008 + 16 × *v*
     - 31:0
     - RW
     - none
     - Message data
   * - 0x008 + 16 × *v*
     - 32
     - RW
     - 1
     - Vector mask
   * - 0x1000 + 8 × *k*
     - 63:0
     - RO
     - 0
     - Pending bits of vectors 64 × *k* to 64 × *k* + 63 (*k* from 0 to 2)

Byte strobes select the bytes written. Entries above 128 and PBA words
above 2 read as zero and ignore writes. The table and PBA are PCIe function
state, so only ``rst_n`` resets the masks and pending bits.

Completions
-----------

Admin and I/O completions take turns when both are waiting. The engine
maps the SQID to its CQ (admin completions always use CQ 0), reads the CQ's
tail and phase, and writes this entry at BASE + 16 × TAIL.

.. list-table:: CQE layout (little-endian, DW0 in ``data`` bits 31:0)
   :header-rows: 1

   * - Dword
     - Bits
     - Field
   * - DW0
     - 31:0
     - ``dw0``
   * - DW1
     - 31:0
     - ``dw1`` of an admin completion, 0 for I/O
   * - DW2
     - 15:0
     - SQHD, the latest head received on ``i_sqhead`` for the SQ since it
       was enabled, or 0 before the first
   * - DW2
     - 31:16
     - SQID
   * - DW3
     - 15:0
     - CID
   * - DW3
     - 16
     - Phase tag
   * - DW3
     - 24:17
     - Status code
   * - DW3
     - 27:25
     - Status code type
   * - DW3
     - 29:28
     - CRD, always 0
   * - DW3
     - 30
     - More
   * - DW3
     - 31
     - DNR

The tail then advances by one. When it passes SIZE it returns to 0 and the
phase inverts. With nothing waiting, a CQE is on ``o_cplwr`` three cycles
after its completion is accepted, and the pipeline accepts one completion
per cycle, also when consecutive CQEs go to one CQ. Configuration accesses
of the CQ table can hold it for a cycle (see `Requests that meet`_). Every
CQE consumes one reserved entry of its CQ.

Reservations
~~~~~~~~~~~~

Each CQ keeps a count of entries that are free and not promised, which is
SIZE − ((TAIL − HEAD) mod (SIZE + 1)) − reserved. A request for *n* entries
is granted min(*n*, count) and the count drops by the grant. A CQE write
leaves the count unchanged, because it uses a free entry and a promised one.
A head doorbell raises it by the entries freed. A disabled CQ or a CQ number
above 128 is granted 0.

``o_cqres_rsp_valid`` pulses two cycles after the request is accepted, or
three when a head doorbell is applied in the cycle it would have taken. A
new request can be accepted in the cycle the previous one is answered,
except in the one cycle in which a head doorbell reads the CQ's head and
free count. Reservations never wait for CQE writes or for
``i_cplwr_ready``.

Head doorbells
~~~~~~~~~~~~~~

A doorbell is read, checked and applied over five cycles, one doorbell at a
time.
It is invalid when the queue number is above 128, the CQ is disabled, the
head is above SIZE, or the head would pass the tail, that is, when
(new − old head) mod (SIZE + 1) is larger than (TAIL − old head)
mod (SIZE + 1). An invalid doorbell changes nothing and pulses
``o_evt.inv_cq_db`` five cycles after it was accepted. A valid one sets the
head, and reservations see the freed entries from the cycle after.

A doorbell that arrives while ``ctrl.stop`` is high or ``ctrl.ready`` is
low is discarded without an event, and so is one being checked when
``ctrl.clear`` pulses.

Interrupts
----------

After a CQE of a CQ with IEN set is handed to the output FIFO, vector IV
counts one aggregated entry. The vector fires on that entry when IV is 0,
when its DIS bit is set, or when the count reaches THR + 1. Otherwise the
first unreported entry starts the vector's timer. The timer counts quarter
steps of 14,375 cycles on a free-running counter, and with TIME nonzero the
vector fires once the counter has advanced 4 × TIME times since that entry.
The message therefore follows the first entry by between
TIME × 57,500 − 14,375 and TIME × 57,500 cycles, plus up to 130 cycles for
the sweep that checks the timers. The sweep checks one vector a cycle in
vector order, so each vector is checked once every 129 cycles and fires at
the first check after its time has expired. Firing clears the count and the
timer. An entry of the vector that arrives in the cycle of that check fires
the vector at once, and the message covers that entry too.

A vector that fires is delivered when MSI-X is enabled, the function mask
is clear and the vector mask is clear. Delivery reads the table and sends a
4-byte write of the message data to the message address. Otherwise the
vector's pending bit is set. A pending vector is delivered, and its bit
cleared, as soon as all three conditions hold again, so unmasking the
vector, clearing the function mask or setting MSI-X Enable each release it.
When several vectors wait they are served in turn, starting after the last
one served.

A message always follows, on ``o_cplwr``, every CQE that it reports. With
nothing waiting it comes three cycles after its CQE. Messages have priority
over CQEs at the output FIFO.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Reservation and head doorbell of one CQ in the same cycle
     - The doorbell is applied first and the reservation answered a cycle
       later, seeing the freed entries.
   * - Head doorbell while CQEs of the CQ are being written
     - The tail is read when the doorbell is checked. A head over a CQE that
       is not yet on ``o_cplwr`` is invalid.
   * - SQ head report and completion of that SQ in the same cycle
     - The CQE carries the previous head.
   * - SQ head report in the cycle in which the SQ's ``i_sq_enabled`` bit
       rises
     - The head is 0. The arbiter sends no such report, because an SQ is
       enabled only while BUSY is clear, and an assertion checks this.
   * - Admin and I/O completion in the same cycle
     - They alternate, starting with the one not taken last.
   * - Vector fires again while its message is being read
     - A second message is sent.
   * - Vector masked while its message is being read
     - The message is not sent and the pending bit is set. A message that
       is already in the output FIFO is sent.
   * - BAR0 write to a table entry while its message is being read
     - The message uses either the old or the new address and data.
   * - Configuration read or write of the CQ table while completions flow
     - A read, or a write to words 0 to 2, takes the CQ RAM's read port for
       one cycle and the CQE pipeline takes no completion into its state
       stage in that cycle. A write to words 0 to 2 then holds the tail
       advance for one cycle as it writes the word back.
   * - Table write of a CQ while a CQE of that CQ is in the pipeline
     - The CQE uses the word as it is after every write that was written
       back before the CQE left the state stage.

Errors and resets
-----------------

A completion for a disabled CQ, or for an SQ mapped to a CQ number above
128, writes nothing and is dropped. A completion for a CQ with no reserved
entry is a design error and is caught by an assertion.

When ``ctrl.stop`` is high the engine accepts and drops every completion,
drops CQEs and messages that have not reached the output FIFO, and picks no
vector. The FIFO still drains, so a write already offered on ``o_cplwr`` is
never withdrawn. Reservations and doorbells are still served. ``o_idle``
rises once the FIFO is empty.

A ``ctrl.clear`` pulse disables every CQ (tail 0, head 0, phase 1, nothing
reserved), clears the SQ-to-CQ map, sets the head of every SQ to 0, and
clears every aggregation count, timer and vector waiting to fire. THR,
TIME, DIS, the CQ attributes, the MSI-X table, the masks and the pending
bits are kept.

A hard reset returns every register to its reset value and the head of
every SQ to 0. The CQ base addresses and the MSI-X addresses and data sit
in RAM and keep no defined value.

Verification
------------

The engine has no testbench of its own and is exercised by the top-level
tests.
