Data buffer manager
===================

The data buffer (``bnv_data_buf``) holds 128 slots of 4 KiB of data and
64 bytes of metadata in 65 single-port RAMs of 256 words of 256 bits. Data
word ``w`` (0 to 127) of slot ``s`` is placed in RAM ``s/2`` at address
``(s%2)*128 + w``. Metadata word ``m`` (slot word ``128 + m``, ``m`` 0 or 1)
is placed in the metadata RAM at address ``2*s + m``. The RAMs have no write
mask, so every write replaces a whole 256-bit word. The buffer also keeps the
free list and a 4-bit generation number for every slot.

Access ports
------------

Six ports reach the RAMs. Each port is a valid/ready stream carrying a slot
and a word (``buf_rd_t``), plus data and ``last`` on the write ports
(``buf_wr_t``).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - User
   * - ``hwr``
     - write
     - Host DMA engine, placement of host data
   * - ``bwr``
     - write
     - Back-end scheduler, back-end read data and fill
   * - ``hrd``
     - read
     - Host DMA engine, slot data going to the host
   * - ``brd``
     - read
     - Back-end scheduler, write data going to the back end
   * - ``crd``
     - read
     - Compare engine
   * - ``drd``
     - read
     - Dataset Management range reads

A request is accepted in the cycle in which its RAM is granted to it, so
``ready`` is combinational from the ``valid`` of every port. You should drive
``valid`` and the payload from a register. A write is in the RAM once it has
been accepted, and a read accepted in a later cycle returns the new data.

Read data returns on ``o_*_rvalid`` and ``o_*_rdata`` exactly two cycles
after the request was accepted, in request order. The return has no
back-pressure, so the requester must keep room for every read it has
outstanding.

Arbitration
-----------

Every port gets one access per cycle unless two ports address the same RAM
in the same cycle. The RAM then goes to a port that lost the previous cycle
ahead of one that did not, and among equals to the lower port number in the
order of the table above. Two ports that keep colliding therefore alternate,
and a port never waits more than five cycles. A stalled port must hold
``valid`` and its payload, which the buffer checks with assertions.

Cut-through of host reads
-------------------------

The buffer counts the ``bwr`` writes to data words of each slot since the
slot was last freed, and records a ``bwr`` write with ``last`` set. An
``hrd`` request is not accepted until its word is there:

* a data word ``w`` needs at least ``w+1`` counted writes, or ``last`` seen;
* a metadata word needs ``last`` seen.

The rule assumes that the back end writes the data words of a unit in order
from word 0. An ``hrd`` request for a slot that is never written on ``bwr``
waits for ever, so you must only read slots that the back end or the fill
path writes. A held ``hrd`` request does not lose its turn in the
arbitration, because it does not take part until its word is present.

While ``i_ctrl.stop`` is high every ``hrd`` request is accepted whatever
the counts, because the back-end data of a dropped read may never be
written. The data returned is whatever the slot holds, and the DMA sends it
with every byte strobe clear.

Slot allocation
---------------

``o_alloc_valid`` is high whenever a free slot is on offer, with the slot and
its generation on ``o_alloc``. The lowest free slot is offered, and after an
allocation the next one is offered in the following cycle, so one slot can be
allocated every cycle. ``i_free_valid`` returns ``i_free_slot`` to the free
list, adds one to its generation (the 4-bit count wraps) and clears its
cut-through count. Freeing a free slot is an error and is caught by an
assertion, and so is a ``bwr`` write to a slot that is not allocated. A slot
can be allocated in the cycle after it was freed.

``o_idle`` is high when every slot is free.

Reset and clear
---------------

A hard reset frees every slot, sets every generation and cut-through count
to zero and empties the read return pipeline. No port accepts a request
while ``rst_n`` is low, and a request offered in the first cycle after reset
is accepted as usual. The first slot is offered in the second cycle after
reset. ``i_ctrl.clear`` has no effect, because the scheduler frees the slots
it holds. ``i_ctrl.stop`` only releases held ``hrd`` requests (see above).
The RAM contents are not reset.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two ports on one RAM in one cycle
     - One is granted, the other waits at least one cycle (see above).
   * - ``hwr`` and ``bwr`` on the same word
     - The word holds the data of the write accepted last. The order is set
       by the arbitration and is free. The block never does this.
   * - Read and write of the same word
     - A read accepted in a later cycle than the write returns the new data.
       They cannot be accepted in the same cycle, since they share a RAM.
   * - ``i_free_valid`` and an allocation of the same slot
     - Cannot happen, because only free slots are offered and only allocated
       slots may be freed.

Verification
------------

The buffer is tested together with the host DMA engine in
``dv/unit/dma`` (see the host DMA engine chapter). Those tests use the
``hwr``, ``bwr``, ``hrd`` and ``brd`` ports, allocation and free, and
collisions between host reads and back-end writes on the same RAM. The
``crd`` and ``drd`` ports are only exercised at the top level.
