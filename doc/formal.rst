Formal proofs
=============

Three blocks are checked with SymbiYosys at small sizes: the command tag
pool at eight tags, the allocation tracker's pending-deallocate table with
its walker at four entries, and the data buffer's slot free list at eight
slots. A fourth proof shows that a surviving mutant (M24) is equivalent
where it can be seen. Each proof is a small harness under ``formal/`` that
instantiates the unit, constrains its inputs with assumptions and keeps
shadow state of its own. Yosys reads the harness with ``read_slang``, so
every formal property is written there as an immediate assertion. The same
property is written again as a concurrent SVA assertion in the unit, where
Verilator checks it in every simulation.

Run ``make formal`` (``scripts/formal.sh``). The script runs every task of
every ``.sby`` file, prints one line per task with PASS or FAIL and the depth
or "proved (unbounded)", and exits non-zero when a task fails, errors, times
out or is undecided. Every task has a time limit of 120 seconds. Work files
and logs go to ``build/formal``.

The harnesses start in reset and allow a reset in any later cycle. Registers
without a reset start from any value. A cover task for each harness shows
that the events the assertions depend on are reachable, so a cover that is
not reached counts as a failure too.

Tag pool
--------

``formal/bnv_tag_pool_fv.sv`` drives ``bnv_tag_pool`` with ``TAGS = 8``. The
environment takes only an offered tag and frees only a tag that it holds, and
it may clear the pool in any cycle. The harness keeps a bitmap of the tags
it holds.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit assertion
   * - A tag taken, or offered, is not held already
     - ``a_take_unique``
   * - Held tags plus the tags the pool can still hand out (free list,
       counter, offered tag and the read in flight) always come to eight
     - ``a_no_tag_lost``
   * - Every tag sits in exactly one place: held, in the counter range,
       offered, being read, or once in the live part of the free list
     - (harness only, it reads the free-list RAM)
   * - The free-list write pointer equals the read pointer plus the count
     - (harness only)
   * - When a tag is free, one is offered within two cycles
     - (harness only)

The unit assertion ``a_free_held`` checks the environment's side in
simulation: only a held tag is freed.

Allocation tracker ordering
---------------------------

``formal/bnv_trk_order_fv.sv`` drives ``bnv_trk_pipe`` (issue, both compare
stages, the table stage, the table and the walker) with ``ENTRIES = 4`` and
the full 36-bit block index. The back-end queue and the bitmap stage are
free ``ready`` inputs, and unit operations, DSM inserts, ``RELOAD`` and
firmware ``FLUSH`` arrive in any cycle. A unit operation covers one to eight
blocks inside one 256-block line, and an insert covers a nonempty range
whose length fits in 32 bits. Fields that do not steer the table (unit ID,
slot, namespace and the format flags) are held at zero.

A symbolic block ``b`` is chosen in the first cycle and held. A shadow bit
records whether the last table-stage event that covered ``b`` was a mark
(``BE_WRITE`` accepted) or an insert (``BE_DEALLOC`` accepted). A walker
step that leaves the table stage clears the bits ``[lo, hi)`` of ``line`` at
``level``, which stands for the blocks
``[(line * 256 + lo) * 256^level, (line * 256 + hi) * 256^level)``.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit assertion
   * - No walker clear covers ``b`` while the shadow bit says written
     - (harness only, it needs the symbolic block)
   * - A walker clear lies inside its entry as the table holds it at the
       table stage, and the entry is valid
     - ``a_step_inside_entry`` in ``bnv_trk_table``
   * - While ``b`` is written, no valid entry holds ``b`` except one written
       by an insert that has not reached the table stage yet
     - (harness only)

To run at four entries, ``bnv_trk_table``, ``bnv_trk_walker`` and
``bnv_trk_pipe`` take an ``ENTRIES`` parameter (default ``PT_ENTRIES``).
Below 64 entries the table counts its entries in one group, and below eight
entries the walker's scan group wraps, so every entry is scanned twice per
sweep. The product build is unchanged.

Slot free list
--------------

``formal/bnv_buf_alloc_fv.sv`` drives ``bnv_buf_alloc`` with ``SLOTS = 8``.
The environment may take the offered slot in any cycle, frees only a slot
that it holds, and may reset the free list in any cycle. The harness keeps a
bitmap of the slots it holds and a shadow generation per slot. The task
``prove`` runs ``abc pdr``, so the result holds for every depth.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit assertion
   * - A slot taken, or offered, is not held already
     - ``a_offer_is_free``
   * - Every slot is either free in the free list or held, never both and
       never neither (nothing lost or duplicated)
     - (harness only, it needs the held bitmap)
   * - The generation of a slot steps by one on every free and on nothing
       else
     - ``a_free_gen_step``
   * - ``o_idle`` is high exactly when no slot is held
     - (harness only)
   * - A free slot is offered one cycle after a cycle with no offer
     - ``a_offer_progress``

The unit assertions ``a_no_double_free`` and ``a_offer_stable`` check the
environment's side and the offer hold in simulation.

Walker error stream in reset
----------------------------

``formal/bnv_xerr_reset_fv.sv`` drives two copies of ``bnv_walk_seg`` with
the same inputs. The error-stream ready of one copy is the scheduler's
``rst_n && xerr_ready_int``, and that of the other is the mutant's
``rst_n || xerr_ready_int``, with ``xerr_ready_int`` constant one as the
scheduler's response stage drives it. The copies therefore differ only in
ready while ``rst_n`` is low. From the first reset edge on, the harness
asserts that both copies give the same ready and valid outputs and the same
busy flag, and the same segment or error payload whenever it is offered.
The copies start from independent register contents, so a payload is
compared only with its valid. The task ``prove`` runs ``abc pdr``.

The segment stage is the only receiver of ``o_xerr_ready`` in ``bnv_top``,
and the scheduler accepts errors on its internal ready and reads an error's
slot and status only with its valid, so the mutant changes no transfer at
``bnv_top``. It still raises a ready in reset, which the reset checker of
the top-level testbench reports.

Results
-------

Measured with ``make formal`` on the shared eight-core machine.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Time
   * - ``tag_pool bmc``
     - abc bmc3
     - PASS, bounded, depth 24
     - 18 to 31 s
   * - ``tag_pool cover``
     - smtbmc boolector
     - PASS, all three covers reached by step 11
     - 1 to 3 s
   * - ``trk_order bmc``
     - abc bmc3
     - FAIL, timeout at 120 s after depth 8
     - 120 s
   * - ``trk_order cover``
     - smtbmc boolector
     - PASS, all four covers reached by step 16 (depth 20)
     - 35 s
   * - ``buf_alloc prove``
     - abc pdr
     - PASS, proved (unbounded)
     - 4 s
   * - ``buf_alloc cover``
     - smtbmc boolector
     - PASS, all four covers reached by step 10
     - 2 s
   * - ``xerr_reset prove``
     - abc pdr
     - PASS, proved (unbounded)
     - 44 to 49 s
   * - ``xerr_reset cover``
     - smtbmc boolector
     - PASS, an error, a reset while it is held and a new error after that
       reset reached by step 6
     - 1 s

Depth 24 lets the tag pool hand out all eight tags from its counter, hold
all of them (step 10) and hand one out again from the free list (step 11),
with 13 more cycles checked after that.

The tracker proof is not finished. The earliest cycle in which a walker clear
can meet a written block is step 12 (the cover says so), and no engine tried
decides that step within the limit: ``abc bmc3`` and ``smtbmc`` with
boolector, bitwuzla or yices stop at steps 8 to 12, and ``abc pdr`` does not
converge. A version with a 24-bit block index was no faster. Until it
decides, ``make formal`` fails on this task. In simulation,
``a_step_inside_entry`` runs in every tracker test.

Planted faults
--------------

Each fault was applied to a copy of the unit in ``build/formal`` and run
against the harness.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - ``bnv_tag_pool``: the counter does not advance when a free arrives in
       the same cycle
     - count and one-place assertions fail at step 4
   * - ``bnv_tag_pool``: the free-list read pointer does not advance
     - pointer assertion fails at step 10
   * - ``bnv_buf_alloc``: the slot on offer is not excluded when the next
       one is picked
     - the not-held assertion fails at step 3
   * - ``bnv_trk_pipe``: walker steps in compare stage 2 are not squashed
     - the no-undo assertion fails at step 12 (smtbmc boolector, 15 s, run
       with that assertion alone)
   * - ``bnv_xerr_reset_fv``: ``xerr_ready_int`` taken from a free input, so
       the mutant also raises ready out of reset
     - the valid and busy assertions fail at step 4
   * - ``bnv_xerr_reset_fv``: the error payload compared without its valid
     - the payload assertion fails at step 1

What is left out
----------------

The tag pool proof leaves out the command table around it, the macro
version of the RAM wrapper and sizes other than eight tags. The tracker
harness leaves out the bitmap cache, DRAM, the back-end stream after the
table stage, the DSM engine (its inserts are free inputs) and table sizes
other than four. It checks the order at the table stage, and the bitmap
stage is relied on to apply line operations in that order. The free-list
proof leaves out the bank array and the cut-through counts around it, and
sizes other than eight slots. The walker error proof covers the segment
stage alone. That the scheduler reads an error only with its valid is taken
from reading ``bnv_sched_rsp``, not proved.
