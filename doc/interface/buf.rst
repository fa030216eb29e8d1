Data buffer manager
===================

The data buffer (``bnv_data_buf``) holds 128 slots of 4 KiB of data and
64 bytes of metadata in 65 single-port RAMs of 256 words of 256 bits, which
map to 65 ``fakeram7_256x256`` macros. Data word ``w`` (0 to 127) of slot
``s`` is placed in data bank ``(w + r(s)) mod 64`` at address
``2*s + w/64``, where ``r(s)`` is ``s[5:0]`` with its bit order reversed.
Metadata word ``m`` (slot word ``128 + m``, ``m`` 0 or 1) is placed in the
metadata bank (bank 64) at address ``2*s + m``. The RAMs have no write mask,
so every write replaces a whole 256-bit word. The buffer also keeps the free
list and a 4-bit generation number for every slot.

Consecutive words of a slot are in consecutive banks, so a stream that walks
a slot in word order touches a new bank every cycle, and two streams that
walk at one word per cycle keep a fixed distance in banks. The stagger makes
slots that are allocated close together start on banks far apart
(slot 0 on bank 0, slot 1 on bank 32, slot 2 on bank 16).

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
``ready`` is combinational from the ``valid`` and payload of every port.
You should drive ``valid`` and the payload from a register. A write is in the RAM once it has
been accepted, and a read accepted in a later cycle returns the new data.

Read data returns on ``o_*_rvalid`` and ``o_*_rdata`` exactly two cycles
after the request was accepted, in request order. The return has no
back-pressure, so the requester must keep room for every read it has
outstanding.

Arbitration
-----------

Every port gets one access per cycle unless two ports address the same RAM
in the same cycle. The RAM then goes to the port that has waited longest,
and among equals to the lower port number in the order of the table above.
A port that loses ages by one each cycle and a port that wins starts again
from zero, so a port that has lost once outranks every port that has not.
Each of the five other ports can therefore win against a waiting request at
most once, and no request waits more than five cycles. No pair of ports can
lock each other out, because the loser of one cycle outranks the winner in
the next. A stalled port must hold ``valid`` and its payload, which the
buffer checks with assertions.

Two streams that walk at one word per cycle and meet on one bank collide
once. The loser falls one word behind, and from then on the two streams are
one bank apart, so they do not meet again until one of them starts a new
unit, jumps to the metadata bank or stalls at its source. A host read that
trails the back-end write of the same slot by 1 to 63 words is always on a
different bank from it. The expected loss of a stream with no source stalls
is therefore about one cycle for each collision at a unit start, which has
a probability of about 1/64 for each other active stream. A host read also
loses about two cycles per unit, one when it moves to a new slot and one
when it waits for ``last`` before the metadata words. The rate bench in ``dv/unit/buf`` requires at least 0.95 beats a
cycle on each of ``hwr``, ``bwr``, ``hrd`` and ``brd`` with all four
running at once, which leaves room for the worst case of one collision with
each other port at every unit start.

The request path is combinational in the cycle of acceptance. The bank
number is one 6-bit add of the word and the reversed slot bits. The ranking
of the ports is computed from the wait counters alone, before the requests
settle. Each bank applies the ranking to the requests on its own to pick its
winner, so the port grants drive only the ``ready`` outputs and a few
registers, and an assertion checks that the two agree. The winner selects
the RAM address and write data through a one-hot AND-OR mux, and the same
one-hot select is registered per read port for the read mux. The read mux
after the RAMs is one flat AND-OR of 65 inputs per read port, captured in
the output register, so the read latency stays at two cycles.

Synthesis of the buffer alone with the ``make synth`` flow
(``BNV_TOP=bnv_data_buf``, before placement) maps the banks to 65
``fakeram7_256x256`` macros and 107,541 cells, and every path meets the
575 MHz clock at both corners under the 30 % input and output budgets of
the constraints.

.. list-table::
   :header-rows: 1

   * - Path at the slow corner
     - Slack
   * - ``i_hrd`` payload to ``o_hrd_ready`` (worst)
     - 36.5 ps
   * - ``i_hrd`` payload to another port's ``ready``
     - 82.4 ps
   * - Ports into the RAM inputs
     - 441 ps
   * - RAM output through the read mux
     - 1,133 ps

The fast corner has 367 ps of setup slack, and hold slack is 22.6 ps at the
slow corner and 13.6 ps at the fast corner. Placement and routing have not
been run, so wire delay across the 65 macros is not included.

Cut-through of host reads
-------------------------

The buffer counts the ``bwr`` writes to data words of each slot since the
slot was last freed, and records a ``bwr`` write with ``last`` set. An
``hrd`` request is not accepted until its word is there:

* a data word ``w`` needs at least ``w+1`` counted writes, or ``last`` seen;
* a metadata word needs ``last`` seen.

A write is counted in the cycle after it is accepted, so that the ``bwr``
grant does not drive the counters of all 128 slots. The rule is applied to
a copy of the counts of the slot that the ``hrd`` request named in the
previous cycle, so that the lookup across the slots ends in a register. A
request for another slot than in the previous cycle therefore waits one
cycle, and a host read of a word is accepted three cycles after the ``bwr``
write of that word at the earliest. A free of the slot clears the copy.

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
assertion, and so is a ``bwr`` write to a slot that is not allocated. An
``hrd`` read accepted in the cycle a slot is freed, or later until the slot
is allocated again, is caught the same way, because the DMA engine must
finish every host write of a unit before its slot is freed. A slot
can be allocated in the cycle after it was freed.

``o_idle`` is high when every slot is free or set in ``i_kept``. The
scheduler sets a slot's bit in ``i_kept`` while the slot is held only by a
fenced unit whose command has completed, so such a slot does not hold a
controller reset or a shutdown. A bit in ``i_kept`` for a free slot is an
error and is caught by an assertion.

Reset and clear
---------------

A hard reset frees every slot, sets every generation and cut-through count
to zero and empties the read return pipeline. No port accepts a request
while ``rst_n`` is low, and ``o_alloc_valid`` and every ``o_*_rvalid`` are
held low from the first cycle of reset. A request offered in the first cycle
after reset is accepted as usual, and it reads the RAM contents from before
the reset. The first slot is offered in the second cycle after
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

Sizes
-----

The buffer has two size parameters. The full sizes are the defaults, and the
layout of the unit alone uses the reduced ones (``syn/sizes.mk``).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Layout size
     - What it sizes
   * - ``SLOTS``
     - 128
     - 16
     - Slots: the free list, the generation numbers, the cut-through counts
       and the depth of every RAM
   * - ``BANKS``
     - 64
     - 8
     - Data banks, a power of two from 2 to 64

In general, data word ``w`` of slot ``s`` is placed in data bank
``(w + r(s)) mod BANKS`` at address ``(128/BANKS)*s + w/BANKS``, where
``r(s)`` is the low ``log2(BANKS)`` bits of ``s`` with their bit order
reversed. A data bank has ``SLOTS*128/BANKS`` words and the metadata bank
``2*SLOTS``. At the layout sizes the eight data banks are 256 words deep and
the metadata bank 32, so every data bank fills one ``fakeram7_256x256`` and
the metadata bank takes half of one ``fakeram7_64x256``.

The bank count is a parameter of its own because the bank logic does not
depend on the slots. Each bank has its own address and write-data mux, and
each read port an AND-OR over every bank, so the cells of the bank array
grow with the bank count and hardly with the slots. With 8 banks two
streams meet at a unit start with a probability of about 1/8 for each other
stream, against 1/64 at full size.

Every port keeps its full width at a reduced size. Assertions check that the
slot of every valid request and of every free is below ``SLOTS`` and that the
bits of ``i_kept`` from ``SLOTS`` up are zero. Slots and generations are
offered as at full size, with the upper slot bits zero. Elaboration stops
with an error for fewer than 2 slots or a bank count outside the range.

Verification
------------

The buffer has its own testbench in ``dv/unit/buf`` (cocotb with pyuvm). A
Python model of the slot contents is written when a write is accepted and
predicts every read word, and every read must return exactly two cycles
after it was accepted. The bench also checks that ``hrd`` never takes a word
before the back end has written it, that no port is ready and no read data
returns while ``rst_n`` is low, and that no slot is handed out twice.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``RateTest``
     - Runs 80 back-end read units (``bwr`` with ``hrd`` behind it on the
       same slot) and 80 host write units (``hwr``, then ``brd`` on the same
       slot) at once on random slots with no source stalls, and requires at
       least 0.95 beats per requesting cycle on each of the four streams.
   * - ``MixedTest``
     - Runs all six ports with 30 % random source stalls, partial host
       reads, placement in random word order and extra ``crd`` and ``drd``
       reads, and reports the rates.
   * - ``CollisionTest``
     - Two slots read in the same word order on all four read ports at
       once. Each port may lose at most three cycles over 128 beats.
   * - ``AllocTest``
     - Takes all 128 slots (lowest first, one a cycle, generation 0), frees
       them in random order and takes them again with generation 1.
   * - ``ResetTest``
     - Resets in mid-traffic, reads a word in the first cycle after reset
       and checks that ``hrd`` is held and the first slot is offered in the
       second cycle. The word's slot is then allocated and a stop releases
       the read.
   * - ``StopTest``
     - A host read of a word not yet written is held and released by
       ``i_ctrl.stop``.

``test_buf`` runs these tests at the full sizes and ``test_buf_layout`` runs
them again on a build with the layout sizes of ``syn/sizes.mk``, where
``AllocTest`` takes all 16 slots and the traffic tests hold at most 16.

The free list is also proved with SymbiYosys at eight slots (see the formal
proofs chapter). The host DMA engine's testbench in ``dv/unit/dma`` uses
the buffer too.
