Formal proofs
=============

Three blocks are checked with SymbiYosys at small sizes: the command tag
pool at eight tags, the allocation tracker's pending-deallocate table with
its walker at four entries, and the data buffer's slot free list at eight
slots. A fourth proof shows that the walker's segment stage behaves the
same whether the error ready it sees is high or low during reset (the
fault of mutant M24, which the reset checker now also catches in
simulation). A fifth proof shows that the scheduler's splitter hands each
unit to the lookahead exactly once. Each proof is a small harness under ``formal/`` that
instantiates the unit, constrains its inputs with assumptions and keeps
shadow state of its own. Yosys reads the harness with ``read_slang``, so
every formal property is written there as an immediate assertion. The same
property is written again as a concurrent SVA assertion in the unit, where
Verilator checks it in every simulation.

Run ``make formal`` (``scripts/formal.sh``). The script runs every task of
every ``.sby`` file, prints one line per task with PASS or FAIL and the depth
or "proved (unbounded)", and exits non-zero when a task fails, errors, times
out or is undecided. Every task has a wall-clock limit (120 seconds for the
slot free list and the splitter, 300 for the tag pool, 600 for the tracker and 1,200 for
the walker's error handshake), several times its run time, so that a loaded machine does not fail a proof that
decides. Work files and logs go to ``build/formal``.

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
The task ``prove`` runs k-induction of depth 4 with ``smtbmc bitwuzla``, so
the result holds for every depth. The one-place and pointer properties below
make the induction go through.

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
stages, the table stage and the table) with ``ENTRIES = 4``, which is one
table group of four entries, the unit queue
at its product depth of eight entries and the full 36-bit block index. The back-end queue and the bitmap stage are free
``ready`` inputs, and unit operations, DSM inserts, ``RELOAD`` and firmware
``FLUSH`` arrive in any cycle. A unit operation covers one to eight blocks
inside one 256-block line, and an insert covers a nonempty range whose length
fits in 32 bits. Fields that do not steer the table (unit ID, slot,
namespace and the format flags) are held at zero. The free input
``i_dealloc_accepted`` stands for the back end taking a queued
``BE_DEALLOC``. The harness counts the inserts that have left the table
stage and are not yet accepted, assumes an acceptance only while that count
is above zero, and holds the count within the queue's four entries.

The proof tasks cut the walker's choice. They replace ``step_valid`` and
``step_entry`` of ``bnv_trk_walker`` by free inputs, so a step of any entry,
valid or not, may be offered in any cycle, and several steps may be in the
pipeline at once. Every sequence of steps that the walker can issue is one of
these, so the property holds on the real unit too. The walker only decides
which entry shrinks next and when, and a step is applied by the table stage
against the entry as the table holds it, which is what the proof covers. The
pipe's own check at issue refuses an entry that is not valid or waits for
its deallocate, so the proof does not rely on the walker's scan. The cover
task keeps the real walker.

For each entry the harness counts the accepts that the entry still waits
for. An insert waits for every unaccepted insert issued before it and for
itself, the right part of a split for the most of those that the entries it
cuts wait for, and every accept takes one off each count.

A symbolic block ``b`` is chosen in the first cycle and held. A shadow bit
records whether the last table-stage event that covered ``b`` was a mark
(``BE_WRITE`` accepted) or an insert (``BE_DEALLOC`` accepted). A walker
step that leaves the table stage clears the bits ``[lo, hi)`` of ``line`` at
``level``, which stands for the blocks
``[(line * 256 + lo) * 256^level, (line * 256 + hi) * 256^level)``. An entry
is young while the insert that wrote it has not left the table stage.

The proof is unbounded. Each task runs k-induction of depth 1 with
``smtbmc bitwuzla`` on one group of properties and assumes the groups that
the tasks before it have proved, so no group relies on a later one. The
properties of one group are proved together. The harness selects the group
with the macro ``FV_GROUP``.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties proved
     - Unit assertion
   * - ``flow``
     - Operations in the stages and inserts in the skid buffer keep the
       input rules. The queue's issue
       pointer is ahead of its head by the number of queue operations in
       the stages. Every operation that may take an entry has a free one
       reserved, and the table's registered free count and empty flag
       never overstate its free entries. The search for the largest end
       runs only under a splitting write. The span of the pipe's insert
       numbers equals the inserts in the stages plus the unaccepted
       deallocates, its mask holds exactly the numbers of that span, and an
       insert at compare stage 1 has the newest number.
     - ``a_dealloc_wait_bound``, ``a_seq_window``, ``a_insert_seq``,
       ``a_stage_ops_ok``, ``a_ins_buffer_ok``, ``a_iq_in_flight``,
       ``a_entries_reserved`` in
       ``bnv_trk_pipe``, ``a_free_bound``, ``a_empty_bound`` and
       ``a_max_under_split`` in ``bnv_trk_table``
   * - ``compare``
     - A write at compare stage 2 holds the compare of the table as it
       stands now, and a step there holds its entry as it stands now
     - ``a_c2_mark_current``, ``a_c2_step_current``
   * - ``stage``
     - A young entry holds exactly its insert's range. A write at the table
       stage holds its classes (trim the end, trim the start, retire,
       split) against every entry but the young ones. A live step at the
       table stage works on a valid entry that is not young.
     - ``a_insert_owns_entry``, ``a_t_mark_current``, ``a_step_entry_old``
   * - ``ranges``
     - Every entry is a nonempty range that ends at or below block 2^36.
       Each table group holds the largest end of its containing entries
       over the bits searched so far, the four-group step holds the largest
       of its groups, and a finished search holds the largest end of all,
       which a containing entry has. A live step
       at the table stage clears a nonempty piece of its entry and leaves a
       nonempty part or retires the entry.
     - ``a_entry_nonempty``, ``a_max_groups``, ``a_max_quads``,
       ``a_max_found``,
       ``a_step_leaves_part``
   * - ``written``
     - While ``b`` is written, no valid entry holds ``b`` except a young one
     - (harness only, it needs the symbolic block)
   * - ``order``
     - No walker clear covers ``b`` while the shadow bit says written, and
       a clear lies inside its entry as the table holds it at the table
       stage. A step leaves the table stage only when its entry waits for
       no accept, and a step in any stage works on such an entry. An entry
       that waits is marked in the pipe's mask by a number no older than
       the last insert it waits for, and a split under way has registered
       that an entry it cuts waits.
     - ``a_step_inside_entry`` (the second part), ``a_step_after_accept``
       and ``a_young_held`` in ``bnv_trk_pipe``, ``a_split_held_current``
       in ``bnv_trk_table``

The unit assertions are the same properties written as concurrent SVA in
``bnv_trk_pipe`` and ``bnv_trk_table``, so every tracker simulation checks
them. Those in the pipe keep their own record of the young entries.

To run at four entries, ``bnv_trk_table``, ``bnv_trk_walker`` and
``bnv_trk_pipe`` take an ``ENTRIES`` parameter (default ``PT_ENTRIES``).
Below 64 entries the table counts its entries in one group, and below eight
entries the walker's scan group wraps, so every entry is scanned twice per
sweep. The product build is unchanged.

Slot free list
--------------

``formal/bnv_buf_alloc_fv.sv`` drives ``bnv_buf_alloc`` with ``SLOTS = 8``.
The environment may take the offered slot in any cycle, frees only a slot
that it holds, sets ``i_kept`` only for slots that it holds, and may reset
the free list in any cycle. The harness keeps a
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
   * - ``o_idle`` is high exactly when no slot is held other than those set
       in ``i_kept``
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

Splitter unit port
------------------

``formal/bnv_sched_ctl_fv.sv`` drives ``bnv_sched_ctl`` with ``QUEUES = 2``
and ``CONTEXTS = 4``, with its count RAMs, tag match and both end FIFOs. The
inputs follow only the partner rules of the ports. A command, a finished
unit and a Dataset Management request are held with their payload until
taken, and every SQ number and context index stays below the sizes. Cancels, binds, the ring head, the readies of
the unit, done and job ports, stop and clear come in any cycle. The harness
keeps the block count of the command being split, the first block that its
next unit must have, and whether its last unit has been taken.

The task ``prove`` runs k-induction of depth 8 with ``smtbmc yices``, so the
result holds for every depth. The last two rows below make the induction
go through.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit assertion
   * - A unit is counted (``unit_fire``) exactly in the cycles that the
       lookahead takes it on ``o_unit_valid`` and ``i_unit_ready``
     - ``a_unit_take_counted``
   * - An offer that is not taken stays offered with the same unit, unless
       the command is cancelled (error, SQ deletion or stop) or cleared
     - ``a_unit_hold``
   * - A unit taken starts at the block where the unit taken before it
       ended
     - (harness only)
   * - No unit of a command is taken after its last unit
     - (harness only)
   * - The end FIFO holds at most its two entries
     - ``a_count_bound`` in ``bnv_fifo``
   * - While a command is split, the splitter's next block and its blocks
       left add up to the command's block count, at least one block is left,
       and its last unit has not been taken
     - (harness only)

The cover task reaches a last unit that waits for room in the end FIFO, the
take of such a unit once room frees up, the last unit of a command of
several units, and the next command taken in the cycle the last unit is
taken.

Results
-------

Measured with ``make formal FORMAL_JOBS=2`` on the shared eight-core
machine at a load average of about 20. CPU time is the sum over the task's
processes, and the wall time includes the wait for a core.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - CPU time
     - Wall time
   * - ``tag_pool prove``
     - smtbmc bitwuzla, k-induction depth 4
     - PASS, proved (unbounded)
     - 16 s
     - 26 s
   * - ``tag_pool cover``
     - smtbmc boolector
     - PASS, all three covers reached by step 11
     - 1 s
     - 4 s
   * - ``trk_order flow``
     - smtbmc bitwuzla, k-induction depth 1
     - PASS, proved (unbounded)
     - 6 s
     - 9 s
   * - ``trk_order compare``
     - smtbmc bitwuzla, k-induction depth 1
     - PASS, proved (unbounded)
     - 16 s
     - 25 s
   * - ``trk_order stage``
     - smtbmc bitwuzla, k-induction depth 1
     - PASS, proved (unbounded)
     - 18 s
     - 30 s
   * - ``trk_order ranges``
     - smtbmc bitwuzla, k-induction depth 1
     - PASS, proved (unbounded)
     - 20 s
     - 33 s
   * - ``trk_order written``
     - smtbmc bitwuzla, k-induction depth 1
     - PASS, proved (unbounded)
     - 74 s
     - 103 s
   * - ``trk_order order``
     - smtbmc bitwuzla, k-induction depth 1
     - PASS, proved (unbounded)
     - 5 s
     - 8 s
   * - ``trk_order cover``
     - smtbmc boolector
     - PASS, all five covers reached by step 17 (depth 20)
     - 35 s
     - 47 s
   * - ``buf_alloc prove``
     - abc pdr
     - PASS, proved (unbounded)
     - 1 s
     - 2 s
   * - ``buf_alloc cover``
     - smtbmc boolector
     - PASS, all five covers reached by step 10
     - 1 s
     - 2 s
   * - ``xerr_reset prove``
     - abc pdr
     - PASS, proved (unbounded)
     - 123 s
     - 787 s at a load average of about 23
   * - ``xerr_reset cover``
     - smtbmc boolector
     - PASS, an error, a reset while it is held and a new error after that
       reset reached by step 6
     - not recorded
     - 1 to 2 s
   * - ``sched_ctl prove``
     - smtbmc yices, k-induction depth 8
     - PASS, proved (unbounded)
     - 1 s
     - 2 s
   * - ``sched_ctl cover``
     - smtbmc boolector
     - PASS, all four covers reached by step 6
     - 1 s
     - 2 s

The ``sched_ctl`` rows come from ``make formal FORMAL_JOBS=2`` at a load
average of about 3, in which the whole run took 72 s.
The ``xerr_reset`` rows were measured again after the segment stage gained
its two-entry output FIFO, one task at a time by ``sby`` beside other work.
After the segmenter registered its stop and clear input, both tasks were
run again the same way at a load average of about 6 to 8. The proof passed
in 73 s (71 s of CPU time), and the cover task reached every cover by step
6 in 2 s.
The whole of ``make formal`` took 2.7 minutes and 197 s of CPU time before
that change. On
the same machine at a load average of about 22, one run took 6.6 minutes,
with ``trk_order written`` alone at 259 s, well inside its limit.
After the unit queue went from four to eight entries, the seven
``trk_order`` tasks were run again on their own with ``sby`` at a load
average of about 24, and all passed, taking 8, 18, 54, 19, 124, 5 and 36 s
of process time in the order of the table. After the table was split into
groups with the new search for the largest end, the seven tasks were run
again on their own with ``sby``, one at a time at a load average of 6 to 10,
and all passed in 4, 11, 10, 18, 24, 3 and 18 s of wall time. With the
walker's wait for the deallocates of each entry, ``make formal`` with
``FORMAL_JOBS=2`` passed every task, the seven ``trk_order`` tasks in 5, 7,
6, 9, 11, 5 and 20 s of wall time.

A bounded check of the tracker does not reach far enough. Step 12 is the
first at which the real walker's clear can meet a written block, and no
engine decided more than 8 to 12 steps within the limit. The induction
does not depend on the depth. It needs the invariants of the first four
tasks, because a step or write at the table stage acts on compare results
taken two cycles earlier, and the proof must know that the table has not
changed since.

You can check one group alone, with no assumption, as a bounded search by
reading the harness with ``-DFV_ONLY=<task number>`` (``flow`` is 1 and
``order`` is 6), which is how the planted tracker fault below was run.

Planted faults
--------------

Each fault was applied to a copy of the unit and run
against the harness.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - ``bnv_tag_pool``: a free in the cycle of a free-list read is not
       counted
     - ``tag_pool prove`` fails in the induction step in 3 s (count,
       pointer and one-place assertions)
   * - ``bnv_tag_pool``: the free-list read pointer does not advance
     - ``tag_pool prove`` fails in the induction step in 3 s (pointer and
       one-place assertions)
   * - ``bnv_buf_alloc``: the slot on offer is not excluded when the next
       one is picked
     - the not-held assertion fails at step 3
   * - ``bnv_trk_pipe``: walker steps in compare stage 2 are not squashed
     - ``flow`` and ``compare`` still pass. ``stage`` and ``ranges`` fail in
       the induction step (10 s and 8 s). With ``-DFV_ONLY=6`` and the walker
       cut, ``smtbmc boolector`` finds the trace in 14 s: an insert and then
       a mark over ``b`` leave the table stage, and at step 6 the stale step
       clears ``b``. With the real walker the same fault needs 12 steps.
   * - ``bnv_xerr_reset_fv``: ``xerr_ready_int`` taken from a free input, so
       the mutant also raises ready out of reset
     - the valid and busy assertions fail at step 4
   * - ``bnv_xerr_reset_fv``: the error payload compared without its valid
     - the payload assertion fails at step 1
   * - ``bnv_sched_ctl``: a command's last unit offered without room for
       its end record (``o_unit_valid = splitting && !cancel``)
     - ``sched_ctl prove`` fails in the base case at step 5 in 1 s, where a
       Flush's unit is taken while the end FIFO is full and not counted.
       With the count assertion and the split invariants left out, the
       unit is taken a second time at step 6 and the once-only assertion
       fails.

What is left out
----------------

The tag pool proof leaves out the command table around it, the macro
version of the RAM wrapper and sizes other than eight tags. The tracker
harness leaves out the bitmap cache, DRAM, the back-end stream after the
table stage, the DSM engine (its inserts are free inputs), the walker's
entry choice (cut to free inputs, as described above) and table sizes other
than four. None of these changes what the table stage does with a step or a
write, because each reaches the table stage only as an operation with its
range or entry. The proof checks the order at the table stage, and the
bitmap stage is relied on to apply line operations in that order. The free-list
proof leaves out the bank array and the cut-through counts around it, and
sizes other than eight slots. The walker error proof covers the segment
stage alone. That the scheduler reads an error only with its valid is taken
from reading ``bnv_sched_rsp``, not proved. The splitter proof leaves out
the lookahead ring and everything behind it, whose ready is a free input,
and sizes other than two SQs and four contexts. It does not check the
counts of finished units or the command ends.
