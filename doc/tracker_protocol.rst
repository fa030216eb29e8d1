Allocation tracker protocol models
==================================

The allocation tracker's protocol is model-checked with Rumur, in three small
Murphi models under ``model/``. Run them with ``make model`` (outside CI).
The pipeline is checked in two parts, the table pipeline and the cache
pipeline, because one model of both multiplies their state spaces. Each model
finishes within about two minutes on a loaded eight-core machine.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States (``make model``)
   * - ``trk_messages.m``
     - 2 blocks in one level-0 line with one parent bit, 2 table entries,
       2 data values, a back-end stream of 4, 5 host operations, one hard
       reset
     - 6,090,249, no error
   * - ``trk_pipeline.m``
     - 3 blocks, 2 table entries, compare split over two stages, 5 host
       operations
     - 1,140,966, no error
   * - ``trk_cache.m``
     - 3 lines, 2 ways, 3 parked operations, 2 miss IDs, one write-back in
       flight, 3 operations of one or two lines
     - 167,048, no error

Message model
-------------

The message model has the pending-deallocate table, a level-0 bitmap line
behind a one-line cache, a parent bit in flops written through to DRAM, DRAM
read and write messages, the back-end request stream and back-end contents,
and a hard reset at any point. Host operations are a one-block write (mark),
a one-block read (lookup, then a back-end read), and a one-range deallocate
(insert). A namespace format sends the same insert message for each of its
pieces, so the models cover it without change. The walker steps any entry. A ghost copy of what each block must
read as is updated when an operation completes. A read must return what the
ghost says. A read completed after a reset that lost an unacknowledged write
may return either the old or the new contents, and every later read must
agree with it. A fill without a miss and a read response without a read are
errors.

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

Note that the back end's no-data flag makes many tracker faults invisible to
the host. A split that loses its right part, for example, still reads as
fill because the back end applied the deallocate. The tests therefore also
check the tracker's own lookup results (DULBE completions depend on them).

What the message model leaves out: more than one level-0 line, lines of
other levels in the cache, several misses outstanding, the pipeline timing
(covered by the second model), DSM range checks, and more than one hard
reset.

Pipeline model
--------------

The pipeline model is cycle by cycle. It has two compare stages (entry 0 is
compared in the first and entry 1 in the second) and a table stage. Insert
writes its entry in the first compare stage and is never squashed. Mark and
walker Step write the table in the table stage and squash the operations in
the compare stages, which replay in order ahead of new work. A mark that
needs a free entry for its split, or an insert that finds none, waits
outside the pipeline. While anything waits, only walker steps and replays
enter. A sequential reference applies every operation in table-stage order.
A lookup must agree with it, a walker clear must never touch a block the
reference holds as written (unless an insert already in the pipeline covers
it), and with the pipeline drained the table and bitmap must equal the
reference.

The model settled these rules:

1. The wait area holds as many operations as the pipeline (three here,
   one a stage). An insert in the first compare stage can take the last
   free entry while a mark in the table stage also needs one, so two can
   wait at once.
2. The walker has one step in flight at a time. With a step issued every
   cycle, each step in the table stage squashed the next, and the replay
   queue overflowed. A step that the pipeline does not take is simply not
   issued.
3. The replay queue holds two operations (the compare depth).
4. A waiting operation is served within twelve cycles in the model. The
   model checks this bound.

Removing the squash makes the model fail. Squashing inserts as well does
not, because a replayed insert only duplicates an entry, so the exemption
of Insert saves an entry rather than being needed for correctness.

What the pipeline model leaves out: the bitmap cache and its miss replay,
DRAM, the back-end stream, and resets (covered by the message model).

Cache pipeline model
--------------------

The cache model is cycle by cycle, with the stages of the RTL: the compare
stage at the head of the input queue, the decide stage, the replay stage, and
the read, update and write stages. It has the tag array with a fill flag, a
dirty flag and the youngest parked operation per way, the parked operations
with a fill flag and one predecessor per line, the miss IDs with their line
reads, one write-back in flight and the DRAM copy. Operations read or write
one or two lines. The compare stage hands its hits to the decide stage, which
allocates every missing line of an operation and parks it in one step. A
writer bumps a version number per line, and each operation records at arrival
the version it must see. Every cycle may bring a fill, the landing of the
write-back and a bank conflict that stalls the read stage. One line read a
cycle is issued as soon as no write-back of its line is in flight, and it
takes the DRAM copy when it is issued. The checks are:

* the decide stage only holds hits on ways that still hold their line;
* the read stage only reads present lines that no fill is pending for;
* every operation sees, at the update stage, the version of each of its
  lines that the arrival order gives;
* once everything has drained, the cache or DRAM copy of each line holds its
  last version;
* a parked operation waits only for a fill that is pending and for a
  predecessor that is parked and not yet taken;
* the pipeline never holds work for two cycles while it moves nothing and
  waits for no fill, write-back or bank.

Each of these changes makes the model fail, which is how the rules of the
design were settled.

.. list-table::
   :header-rows: 1

   * - Change
     - Failure
   * - No stall at the decide stage for a line that an operation in flight
       writes
     - A lookup reads a line before the mark ahead of it has written it
   * - A parked operation does not wait for the operation parked on its
       line before it
     - Two operations on one line apply out of order after a fill
   * - A line read is issued while the write-back of the same line is in
       flight
     - The fill returns the DRAM copy from before the write-back
   * - The compare result is not corrected for a line that the decide stage
       allocates in the same cycle
     - The line is allocated a second time, and an operation on it misses
       the write of the one ahead
   * - The compare result is not corrected for a line that the decide stage
       evicts in the same cycle
     - The decide stage holds a hit on a way that now holds another line
   * - A park waits for a predecessor that has already been taken into the
       replay stage
     - The new operation waits for a release that has already happened and
       never wakes

With four operations the cache model ran past five minutes, so it stops at
three. For the same reason the read queue issues its reads as soon as it may
rather than after a chosen delay, which the fills returning in any order
make up for. Three operations are enough for two of them to wait behind a third on
one line, and three lines in two ways are enough to force an eviction.

What the cache model leaves out: the table pipeline (covered by the pipeline
model), level 3 and the path rule (a line is a version number), DRAM write
order and hard reset (covered by the message model), answer queues, the order
of the read queue (reads leave lowest identifier first), and bank
assignment (any bank conflict is a nondeterministic stall). It also predates
two timing changes of the RTL and has not been run on them: the read stage's
second entry, and the victim ways chosen a cycle ahead of the decide stage.
Simulation assertions cover them instead (``a_victim_usable``,
``a_next_behind``, ``a_parked_held``). The design places
the three levels in disjoint sets, and the model, whose ways are shared by all
lines, keeps the decide stage's own lines from being its victims instead.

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
