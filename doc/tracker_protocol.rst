Allocation tracker protocol models
==================================
The allocation tracker's protocol is model-checked with Rumur, in three small
Murphi models under ``model/``. Run them with ``make model`` (outside CI).
The pipeline is checked in two parts, the table pipeline and the cache
pipeline, because one model of both multiplies their state spaces. Each model
finishes within about a minute on a loaded eight-core machine, and
``make model`` took 2 minutes 16 seconds for all three, compiles included.
``scripts/model.sh`` stops a model that runs past 300 seconds and reports it
as failed.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States (``make model``)
     - Time
   * - ``trk_messages.m``
     - 2 blocks in one level-0 line with one parent bit, 2 table entries,
       2 data values, a tracker request queue of 4, 4 accepted requests not
       yet applied, 5 host operations, one hard reset, 3 insert numbers
     - 17,687,816, no error
     - 60 s
   * - ``trk_pipeline.m``
     - 3 blocks, 2 table entries, compare split over two stages, 5 host
       operations, acceptance of queued deallocates in any cycle, 3 insert
       numbers
     - 4,125,721, no error
     - 33 s
   * - ``trk_cache.m``
     - 3 lines, 2 ways, 3 parked operations, 2 miss IDs, two intake
       entries, one fill register, one write-back, 3 operations of one or
       two lines, cold or warm start
     - 847,710, no error
     - 32 s

Message model
-------------

The message model has the pending-deallocate table, a level-0 bitmap line
behind a one-line cache, a parent bit in flops written through to DRAM, DRAM
read and write messages, the tracker's back-end request queue, the requests
that the back end has accepted, the back-end contents, and a hard reset at
any point. The back end accepts the head of the tracker's queue in any step,
so it may also hold its ready low until the reset. A hard reset loses the
tracker's queue, while accepted writes and deallocates survive it. Host
operations are a one-block write (mark), a one-block read (lookup, then a
back-end read), and a one-range deallocate (insert). A namespace format
sends the same insert message for each of its pieces, so the models cover it
without change. Each insert takes the next of three numbers, which its entry
and its queued deallocate carry. The walker steps an entry while no
deallocate with the entry's number waits in the tracker's queue, and no
entry while three or more wait. The numbers repeat within five operations,
so an accepted entry can wait for a later insert's deallocate, as it can in
the design.

A ghost copy of what each block must read as is updated when an operation
completes. A deallocate completes when it is inserted, and a write when its
bitmap writes are acknowledged and the back end has accepted its data. A
read must return what the ghost says. A deallocate that a hard reset takes
from the tracker's queue is lost, and its blocks return to what they read as
before it (so the later pieces of a format keep their contents). A read
completed after a reset that lost an unacknowledged write may return either
the old or the new contents, and every later read must agree with it. A fill
without a miss and a read response without a read are errors. A walker clear
of a block, whether it goes to the parent bit and DRAM or to the cached line
that is later written back, is an error unless the latest write or
deallocate of the block that the back end has accepted is a deallocate.

The model settled these rules, which the design follows:

1. Writes of one bitmap line must reach DRAM in issue order, and a mark must
   not complete on another write's B response. The design issues every
   bitmap write on one AXI write ID and completes a mark only when every
   write issued up to its own is acknowledged. The
   counterexample had the walker's parent-clear write and a mark's
   parent-set write in flight together, and the mark completed on the
   walker's response. After a hard reset the written block then read as
   fill.
2. A back-end reset answers no read that it holds, while accepted writes and
   deallocates survive. The counterexample had a read's request survive a
   hard reset and answer a later read of the same block with data older
   than a completed write. Generation numbers do not help here because a
   hard reset returns them to zero.
3. A clean line is not evicted, and no fill is issued, while a write of that
   line is in flight. A fill therefore never overtakes a writeback.
4. A mark whose path crosses a cleared parent materializes the line as zeros
   without a DRAM read, writes the line, and writes the parent bit only
   after the line's B response. The write completes after both.
5. A mark trims every entry that holds its blocks to the left part and adds
   one entry for the union of the right parts, so one free entry is always
   enough. Removing the trim makes the model fail (a walker clear undoes an
   acknowledged write).
6. The walker takes no step on an entry while a deallocate with the entry's
   number waits in the tracker's queue (``WALK_AFTER_ACCEPT``). With the
   rule switched off the model fails. A
   written block is deallocated with its whole line, the walker clears the
   parent bit and the write reaches DRAM, a hard reset loses the queued
   deallocate, and the block then reads as fill although the back end still
   holds its data. The same happens to a range of part of a line, whose
   cleared line is written back before the reset. The clear check above
   fails one step earlier, at the walker's clear.
7. The right part of a split takes the newest number issued when an entry
   that it cuts waits, and otherwise the number of the deallocate accepted
   last. Giving it the number accepted last in both cases makes the model
   fail at the walker's clear of the right part.

Note that the back end's no-data flag makes many tracker faults invisible to
the host. A split that loses its right part, for example, still reads as
fill because the back end applied the deallocate. The tests therefore also
check the tracker's own lookup results (DULBE completions depend on them).

What the message model leaves out: more than one level-0 line, lines of
other levels in the cache, several misses outstanding, the pipeline timing
(covered by the second model), DSM range checks, more than one hard reset,
and a back-end reset on its own (the back end's accepted requests and the
tracker's queue are lost or kept only together with the tracker's hard
reset). The back end's response to a write is taken to follow its acceptance
at once.

Pipeline model
--------------

The pipeline model is cycle by cycle. It has two compare stages (entry 0 is
compared in the first and entry 1 in the second) and a table stage. Insert
writes its entry in the first compare stage and is never squashed. Mark and
walker Step write the table in the table stage and squash the operations in
the compare stages, which replay in order ahead of new work (a squashed
step goes back to the walker instead). A mark that needs a free entry for
its split, or an insert that finds none, waits outside the pipeline. While
anything waits, only walker steps and replays enter. An insert queues its
deallocate as it leaves the table stage, and the back end accepts the oldest
queued deallocate in any cycle. An insert takes the next of three numbers
as it writes its entry, and the walker issues a step only on a valid entry
whose number is not among those of the written inserts not yet accepted
(every entry waits while three or more are). No step is issued in a cycle in
which the table stage writes the table. A
sequential reference applies every operation in table-stage order. A lookup
must agree with it, a walker clear must never touch a block the reference
holds as written (unless an insert already in the pipeline covers it), a
step must never clear an entry (or the split part of one) whose deallocate
has not been accepted, and with the pipeline drained the table and bitmap
must equal the reference.

The model settled these rules:

1. The wait area holds as many operations as the pipeline (three here,
   one a stage). An insert in the first compare stage can take the last
   free entry while a mark in the table stage also needs one, so two can
   wait at once.
2. The walker has one step in flight at a time, because a step that writes
   the table squashes the steps behind it. A step that the pipeline does not
   take is simply not issued.
3. The replay queue holds two operations (the compare depth).
4. A waiting operation is served within eight cycles once an entry can be
   stepped. The model counts the cycles from the last cycle in which every
   valid entry waited for its deallocate and checks the bound (seven
   fails). Each squash of a step costs the cycle in which no step is
   issued. While every entry waits for the back end the wait has no bound.
5. The walker issues a step only on an entry whose insert's deallocate the
   back end has accepted (``WALK_AFTER_ACCEPT``). With the rule switched off
   the model fails: two inserts fill the table, a third waits, and the
   urgent step clears an entry whose deallocate is still queued.
6. Only an entry waits, so an insert takes its number when it writes its
   entry. The design reserves the entry when it issues an insert and
   numbers it then.
7. A squashed step goes back to the walker, which issues it again through
   the check of its entry. Replayed in order like other operations, it
   fails: the mark that squashed it frees an entry, a waiting insert takes
   that entry, and the replayed step enters behind the insert and clears
   its entry before its deallocate is accepted.
8. A step reads its entry as it leaves the first compare stage, and any
   table write after that squashes it.
9. No step is issued in a cycle in which the table stage writes the table,
   as in the design, where nothing is issued in that cycle. Without this
   rule the model fails: a step is chosen for an accepted entry in the
   cycle in which a mark removes that entry and puts the right part of its
   split, whose deallocate is not accepted, in the same entry, and the step
   reads and clears the new entry. The design also never puts the right
   part in an entry freed in the same cycle.
10. The right part of a split takes the newest number when an entry that it
    cuts waits. Giving it the number accepted last makes the model fail: a
    write splits an entry whose deallocate is queued, and the walker clears
    the right part.

Removing the squash makes the model fail. Squashing inserts as well does
not, because a replayed insert only duplicates an entry, so the exemption
of Insert saves an entry rather than being needed for correctness.

What the pipeline model leaves out: the bitmap cache and its miss replay,
DRAM, resets (covered by the message model), and of the back-end stream all
but the acceptance of deallocates. The request queue has no depth in the
model, so an insert never waits in the table stage for room, and the
requests of marks and lookups are not in it. The design's entry reservation
at issue is replaced by the wait outside the pipeline. The walker may step
any entry that does not wait, so its scan and its shortest-first choice are
left out. The design has sixteen numbers, of which at most seven wait, so it
never reaches the case in which every entry waits because of the count.

Cache pipeline model
--------------------

The cache model is cycle by cycle, with the stages of the redesigned cache
control: the compare stage at the head of the operation queue, the decide
stage, the replay stage, the read stage with its two intake entries, the
update and write stages, and the fill register between the DRAM read data and
the line banks. It has the tag array with a fill flag, a dirty flag and the
youngest parked operation per way, the parked operations with a fill flag and
one predecessor per line, the miss IDs with their line reads, one write-back
and the DRAM copy. Operations read or write one or two lines. A writer bumps a
version number per line, and each operation records at arrival the version
it must see.

Every decision of the decide and replay stages is taken from the state as
the cycle starts: the compare result loaded in the cycle before (corrected at
the load edge for the decide stage's own allocation), the write flags of the
intake, read, update and write stages, the fill and park flags, the victims
chosen in the cycle before, and the room in the intake (its second entry
empty). A way or a line released in a cycle is therefore usable in the next.
Each cycle may bring a DRAM fill into the fill register, one step of the
write-back (bank read, DRAM write with the dirty flag cleared, landing), a
bank conflict that stalls the read stage, and a hold of the write stage (for
the DRAM write channel or an answer queue). The fill register writes its bank
unless the write stage writes one in that cycle, and its miss ID is freed
when it takes the fill. The model starts cold, or with lines 0 and 1 cached,
each clean or dirty over an older DRAM copy.

The checks are:

* the decide stage only holds hits on ways that still hold their line;
* a victim chosen a cycle ahead is still free when it is used (not filling,
  parked on, in a stage or at the replay stage, and no dirtier than seen);
* the read stage only reads present lines that no fill is pending for;
* every operation sees, at the update stage, the version of each of its lines
  that the arrival order gives (no operation is reordered on a line);
* the read intake never overflows;
* once everything has drained, every operation has completed once and the
  cache or DRAM copy of each line holds its last version (none is lost);
* a clean cached line equals its DRAM copy unless its write-back is in flight;
* a parked operation waits only for a pending fill and for a predecessor that
  is parked and not yet taken (no deadlock);
* the pipeline never holds work for two cycles while it moves nothing and
  waits for no fill, write-back, bank or write stage (progress).

Each rule below can be switched off by a constant at the top of the model,
and each makes the model fail when it is switched off. That is how the rules
were settled.

.. list-table::
   :header-rows: 1

   * - Rule switched off
     - Failure
   * - The decide stage holds an operation while a write of one of its lines
       is in the intake, read or update stage (``HOLD_WRITE``)
     - A lookup passes a mark that has just left the replay stage and reads
       the line before the mark has written it
   * - The hold lasts until the write stage has written the line
       (``HOLD_WRITE_STAGE``)
     - A lookup passes while the write stage waits with its write, and reads
       the line before it
   * - The replay stage holds its operation the same way (``HOLD_REPLAY``)
     - A lookup parked behind a mark on a cold line replays right behind it
       and reads the line before the mark has written it
   * - An operation whose line has a parked operation parks too, rather than
       passing (``WAIT_PARKED``)
     - A lookup that arrives after the fill passes the mark parked on the line
   * - A park waits for the operation parked on its line before it
       (``CHAIN_PRED``)
     - Two operations on one line replay out of order after a fill
   * - A park does not wait for a predecessor already taken into the replay
       stage (``SKIP_TAKEN``)
     - The new operation waits for a release that has already happened and
       never wakes
   * - A park does not wait for a predecessor taken in the same cycle
       (``SKIP_TAKING``)
     - As above, for the take of the cycle of the park
   * - A park does not wait for a fill written in the same cycle
       (``DROP_SAME_FILL``)
     - The parked operation waits for a fill that has already landed and
       never wakes
   * - The victims of an operation held at the decide stage are chosen again
       every cycle (``RECHOOSE_HELD``)
     - A miss whose only way was busy when its victim was chosen waits for
       ever
   * - The compare result is corrected for the line that the decide stage
       allocates in the same cycle (``FIX_ALLOC``)
     - The line is allocated a second time, and a write to it is lost
   * - The compare result is corrected for the way that the decide stage
       evicts in the same cycle (``FIX_EVICT``)
     - The decide stage holds a hit on a way that now holds another line
   * - A victim is never a line with a parked operation (``VICTIM_PARKED``),
       a line in a stage (``VICTIM_BUSY``), or, for the operation loaded
       next, a line or victim of the operation leaving the decide stage
       (``VICTIM_SPARE``)
     - A victim chosen a cycle ahead is no longer free when it is used
   * - No line read is issued while a write-back of the line is in flight
       (``READ_AFTER_WB``)
     - The fill returns the DRAM copy from before the write-back, so a clean
       line differs from DRAM
   * - Parked operations are woken, and the fill flag cleared, when the fill
       register writes the bank rather than when it takes the fill
       (``WAKE_AT_WRITE``)
     - A line is present before the fill register has written it. No
       operation reads it early, because a woken operation needs two cycles
       to reach the read stage while the fill register waits at most one,
       so only the check of clean lines fails
   * - An operation that writes a line whose write-back has not yet issued
       its DRAM write holds at the decide and replay stages until it has
       (``HOLD_WRITEBACK``)
     - A miss starts the write-back of a dirty line, then takes another way
       that has just been released and leaves the decide stage. A write
       right behind it hits the dirty line and writes it, and the
       write-back, which read the line before, clears the dirty flag. The
       line is then clean in the cache and newer than DRAM, so the write is
       lost when the line is evicted.

The last rule is new with the model of the redesigned stages, and the
design needs it in its present form too, because a held miss has always
chosen its victims again every cycle. Note that for a mark the loss shows
in DRAM at once, because the write stage's write-through goes ahead of the
write-back's write, which then puts back the line from before the mark.

Four more switches leave the model passing. With ``VICTIM_FILL`` or
``VICTIM_REPLAY`` off the model reaches exactly the same states, because a
line being filled always has its allocating operation parked on it, and the
operation at the replay stage keeps its park until it leaves. The fill flag
and the replay stage's lines therefore add nothing to the victim choice
beyond the park flag. With ``REPLAY_FIRST`` off (the decide stage ahead of
the replay stage into the intake) order still holds. ``INTAKE_ROOM`` cannot
fail at this size, because three operations
never fill the read stage and both intake entries and bring a fourth.

The cache model stops at three operations, because an earlier and smaller
version of it ran past five minutes with four. This version was not run with
four. Its warm start lets three operations meet on cached and dirty lines. Three operations are enough for two of them to wait behind a third on
one line, and three lines in two ways are enough to force an eviction. For
the same reason the read queue issues its reads as soon as it may rather
than after a chosen delay, which the fills returning in any order make up
for.

What the cache model leaves out: the table pipeline (covered by the pipeline
model), level 3, zero fills and the path rule (a line is a version number),
the write-through of marks (every writer leaves its line dirty) and DRAM
write order (covered by the message model), hard reset, the answer queues
(the write stage's hold stands for them), the order of the read queue (reads
leave lowest identifier first), bank assignment (any bank conflict is a
nondeterministic stall), the register copies kept for fanout (they hold the
same values), and the firmware flush and reload. The design places the three
levels in disjoint sets, and the model, whose ways are shared by all lines,
keeps the decide stage's own lines from being its victims instead.

Tests from the models
---------------------

Each counterexample is a directed case in the tracker's own testbench and
at the top level.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Test
   * - Walker parent clear and a mark's parent set in flight together, then
       a hard reset
     - Deallocate a whole line, write one block of it while the walker
       runs, hard reset, read the block
   * - A read outstanding at a hard reset, then a write and a read of the
       same block
     - Hard reset with a read outstanding at the back end, then write and
       read the block
   * - Two operations waiting for a free entry
     - Full table, a mark that splits and an insert in flight together
   * - Walker steps squashing each other
     - Full table with a mark waiting while the walker retires entries
   * - A whole-line range cleared by the walker and written through to DRAM
       while its deallocate waits in the tracker's queue, then a hard reset
       and a read of a written block
     - ``FormatResetTest``: a format of four pieces, the back end accepts
       two deallocates and holds its ready low, a hard reset with DRAM
       kept, and reads of written blocks of the third and fourth pieces
   * - Part of a line cleared by the walker and written back while its
       deallocate waits, and a step of an entry whose deallocate is queued
     - ``test_trk.py::DeallocHeldWalkerTest``: a DSM range with partial
       lines at both ends and one whole level 3 bit, held by the back end,
       then a firmware flush. No bitmap write reaches DRAM until the back
       end takes the deallocate.
   * - Inserts waiting behind a full table while the walker waits for the
       back end
     - ``test_trk.py::FullTableWriteTest``: a second DSM into a full table
       with random back-end backpressure
   * - A step that clears the entry of an insert issued behind it
     - The assertion ``a_step_entry_old`` in every tracker test, and
       ``test_trk.py::RacesTest``
   * - A step chosen in the cycle in which a mark removes its entry and
       puts the right part of its split, whose deallocate waits, in the
       same entry
     - The assertions ``a_step_after_accept`` and ``a_alloc_free`` in every
       tracker test, and ``test_trk.py::DeallocSlowPairTest``, whose walker
       clears are each checked against the deallocates the back end has
       taken
   * - The right part of a split given a number that no waiting insert
       holds while the entry it cuts waits
     - ``test_trk.py::DeallocHeldSplitTest``: a write splits a range whose
       deallocate the back end holds, beside an accepted range. The
       accepted range retires, no walker clear touches the held range
       until the back end takes its deallocate, and both parts retire
       after it.
   * - A lookup reading a line before the mark ahead has written it
     - ``LineOrderTest``: a lookup right behind a mark of the same line,
       eight times
   * - Operations on one line out of order after a fill
     - ``LineOrderTest``: marks and lookups queued behind one cold line
   * - A fill overtaking the write-back of its line
     - ``LineOrderTest``: a line made dirty by the walker is evicted by
       six lines of its set and read again at once
   * - A compare result not corrected for the line that the decide stage
       allocates
     - ``LineOrderTest``: marks and lookups queued behind one cold line
   * - A compare result not corrected for the line that the decide stage
       evicts
     - ``LineOrderTest``: six lines of one set read one after another, with
       the decide stage's level 0 hit checked by an assertion
   * - A park waiting for a predecessor that has left
     - ``RandomMixTest``, ``RandomMixWideTest`` and ``RacesTest``
       (timing dependent; a parked operation that never wakes keeps the
       tracker from going idle, and the tests wait for idle)
   * - A lookup passing a mark that has just left the replay stage, a
       replay right behind a mark on its line, a lookup passing a parked
       mark after the fill, a park behind a predecessor already taken or
       taken in the same cycle, and a fill landing while the operation
       behind is held
     - ``ModelLineGapTest``: a mark then a lookup, two marks then a lookup,
       a lookup then a mark, and a lookup behind a mark of a neighbouring
       line that shares its level 1 line, each on a cold line at every gap
       from 0 to 79 cycles with 60-cycle DRAM reads
   * - A lookup passing a mark whose write stage waits with its write
     - ``ModelWriteHeldTest``: a lookup behind a mark of a cached line at
       gaps of 0 to 11 cycles, with the DRAM write channel paused
   * - A miss that never chooses its victims again, a victim in a stage or
       parked on, and a compare result not corrected for an allocated or
       evicted line
     - ``ModelSetConflictTest``: misses in a full level-0 set behind
       lookups of every cached line, an evicted line looked up or marked
       right behind the miss, one cold line twice, and dirty victims
   * - A write to a line whose write-back has not issued its DRAM write
     - ``ModelWritebackRaceTest``: three slow misses take the clean ways of
       a set, a fourth starts the write-back of the dirty way and then
       takes the first way filled, a mark of the dirty line follows, and
       the line is evicted and read again. No run has shown the stimulus
       reaching the window, so ``WritebackReuseTest`` is the case that fails
       on a cache without the hold (its DRAM copies are checked after a
       restart).

Cache stage rules
-----------------

These are the rules that the cache pipeline model checks and the RTL
implements. Every decision of the decide stage (hit, hold, victim way, park,
miss identifier, hand-over to the read intake) is made from registers of the
cycle before: the compare result loaded with the operation, the fill, park
and dirty flags of its lines, the lines and write flags that the read
intake, read, update and write stages hold, the victim ways chosen for it a
cycle earlier, and the room in the park, the miss identifiers and the read
intake. Nothing that another stage does in the same cycle reaches a decision.
Below, B is an operation and A the one directly ahead of it on the same line.

.. list-table::
   :header-rows: 1

   * - Case
     - Rule
   * - A is in the read intake, read, update or write stage and writes the
       line (a mark or a walker step)
     - B holds at the decide stage, or in the replay stage, until the write
       stage has written the line to its bank. Two lookups never hold, and
       a write behind a lookup does not hold, because the read pipeline is
       in order.
   * - A is parked on the line and not yet taken into the replay stage
     - B parks behind A and replays after it.
   * - A allocated the line in the cycle in which B left the compare stage
     - B's compare result is corrected as it loads, so B parks to wait for
       the fill and for A.
   * - A allocated, in that cycle, the way that held B's line
     - B's hit is cleared as it loads, and B misses and allocates another
       way.
   * - A fill of the line arrives in the cycle in which B parks
     - B does not wait for that fill. A DRAM fill counts as arrived when it
       is taken from the read slice, and a zero fill when it is written.
   * - B reaches the read stage while a DRAM fill of its line has been
       taken but not yet written to its bank
     - The read stage holds B until the bank write.
   * - A line is released (a fill written, an operation leaving a stage,
       the replay stage or the park, a write-back accepted)
     - The line becomes a victim candidate in the next cycle.
   * - B uses a line whose write-back is in flight
     - B holds until the DRAM write is accepted, and the line is no victim
       until then.
   * - B misses and no way of its set is free to be a victim
     - B holds at the decide stage, and its victim is chosen again in every
       cycle.

The decide stage hands an operation to the read intake only while the
intake's second entry is empty, and the replay stage goes first. Where a
rule makes an operation hold, no other operation passes it at the decide
stage, so every line sees its operations in the order in which they left
the table stage.
