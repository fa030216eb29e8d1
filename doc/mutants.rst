Mutants
=======

The mutants are deliberate test bugs. Each one is a one-line fault that
``scripts/mutants_run.py`` applies to a copy of ``rtl/`` under
``build/mutants/``, never to the product, and runs against the test named
for it. ``scripts/mutants_draw.py`` drew the 30 lines once with ``shuf``
(seed 20261), one control and one data line from each unit and the rest
split so that 15 are control logic, and took each line's fault from a fixed
list of operators (``==``, ``!=``, ``&&``, ``||``, ``+``, ``-``, ``<``,
``>``, ``>=``, ``1'b1``, ``1'b0``, ``!``, ``&``, ``|``, ``'0``). The table,
``dv/mutants/mutants.tsv``, was committed before any run. A row leaves it
only if it does not build or its line is gone, and later draws only add
rows. The old and new text of a drawn row never change. The test column
names the test that catches the mutant and is changed when a survivor gets
a new test. For a unit with its own testbench, the case column names the
one test of that testbench that catches the row, and only that test runs.
A top-level row needs no case, because its pytest node runs one test. A
row with an empty case runs the whole testbench, which is kept for the
survivors M08 and M17 so that no choice of test decides their result.

Running the mutants
-------------------

``make mutants`` runs all 30 rows and is part of CI. ``make mutants-unit``
and ``make mutants-top`` run the rows of the units with their own
testbenches (walker, protection engine, DMA engine, data buffer and
tracker) and the rows of the units tested at the top level (register
file, arbiter, command table, scheduler, completion engine and exception
path). A row of a unit with its own testbench may name a top-level test,
and then it is built and run like a top-level row. You can run single rows with
``scripts/mutants_run.py --ids M03,M13``.

For each row the script does the following:

1. It copies ``rtl/`` and finds the row's line by its old text, because
   edits above the line move it. When several lines carry the same text,
   the one nearest the recorded line number is mutated and the script
   says so. A row whose text is gone is reported as "line gone".
2. It builds the mutant. A top-level row gets its own Verilator build of
   the testbench, with the options of ``make test`` except coverage and
   C++ optimization (below). A unit row is
   first linted as part of ``bnv_top`` and then built by its testbench. A
   mutant that does not build is reported as such and is never a kill.
3. It runs the catching test only (the named case of a unit testbench,
   passed in ``BNV_TESTCASE``), under a wall-clock limit of 30 minutes.

A mutant is killed when its test fails and the cocotb results show a
failing test, including a failure raised by the testbench's cycle
watchdog or by an assertion in the RTL. A time-out, a crash without a test
result, a build error and a missing line are never kills.
``dv/mutants/survivors.tsv`` lists every survivor that is proved
equivalent, waived (at most two in the whole table) or still open. The
summary line counts the killed rows and the survivors by kind, for
example::

   mutants: 25 killed, survivors 3 equivalent, 2 waived, 0 open, 0 unlisted, 0 to leave the table, 0 not run, of 30 rows

The run fails when a survivor is open or has no entry in
``survivors.tsv`` (unlisted), when a row's line is gone or a row does not
build (the row must then leave the table), or when a row could not be
run. It also reports each row's CPU time, in ``build/mutants/results.tsv``
and in total.

The Makefile points ``OBJCACHE`` at ``ccache`` when it is installed, and
``.ci/run`` installs it. A top-level mutant is built without coverage and
with the C++ compiled at ``-O0`` (``BNV_QUICK_BUILD=1``), because its one
test is short and its build is most of its cost: an unoptimized build of
the testbench took 105 s of CPU time against 220 s at the default
``-Os``. Before the rows start, the script builds the unmutated testbench
the same way into ``build/top-quick``, which fills the cache. The sources
are named relative to the build folder, so a mutant build compiles only
the files that its changed line touches and reuses the other objects (2
of 29 for M19). When Verilator orders the variables of the model's header
differently (M24), every file misses the cache. The Verilator options are
those of ``make test``, with the same ``--assert``, so a mutant is
simulated exactly as the product is. ``MUTANT_JOBS`` defaults to half the
cores, because every top-level build compiles with two jobs.

Results
-------

Eight rows left the table because their lines are gone after the tracker
cache, the data buffer banks, the tag pool and the SQ busy count were
rewritten: M03, M05, M11, M12, M15, M16, M28 and M30. They are listed with
their reasons in ``dv/mutants/retired.tsv``, and their ids are not used
again. ``scripts/mutants_draw.py --like`` then drew eight lines of the same
units and kinds with seed 20262, M31 to M38, so the table again holds 30
rows, 15 of them control logic. The catching tests of M31 and M34 were
chosen before their runs from what each line does, because the unit's
default test does not reach it. M31 survived its first test,
``SqDeleteTest``, and ``HostReadErrorTest`` now also checks that the SQ's
busy bit is clear after an SQE fetch error drops its SQEs, which kills it.
M36 survived the tracker testbench and then ``BackendFlagTest``.

M20 survived ``CqFullMsixTest`` and was then killed by the new
``CoalesceTimeTest``. Its line was later rewritten, when the timer sweep
was made to fire a due vector on its own entry, so it left the table too,
and ``--like cpl:data`` with seed 20263 drew M39 in its place. M39
survived the unit's default test, ``CqFullMsixTest``, whose vectors do not
use aggregation time, and is killed by ``CoalesceTest``.

M19 and M39 left the table when the coalescing counts and timer stamps
moved into RAM, which rewrote both lines. ``--like cpl:control,cpl:data``
with seed 20265 drew two lines of ``bnv_cqe_build`` in their place, which
the table numbers M63 and M64. The numbers M41 to M62, M65 and M66 are not
used. M63 never sets
the valid bit of the completion stage, so no CQE is written and
``CqFullMsixTest`` fails. M64 changes the reset value of the CID register
of the state stage, which is loaded before the stage is valid, and is
proved equivalent by a sequential miter of ``bnv_cqe_build`` (see below).
Both rows were run alone with ``scripts/mutants_run.py --ids`` and
``COVERAGE=0``. ``make mutants`` has not been run on the table since, so
the results below are those of the rows before.

M07 left the table when the walker resolver's unit ready was held low in
reset, which changed its line, and ``--like walk:control`` with seed 20264
drew M40 in its place. M40 reserves two extents too few for a PRP unit in
the lane's extent FIFO. M08's line did not change, and its eqy proof was
run again on the new ``bnv_walk_seg`` and still holds. It holds again
after the segmenter registered its stop and clear input, and M40 is still
killed by ``prp1_only`` (``scripts/mutants_run.py --ids M08,M40``).

M09 and M23 left the table when the merge entries and the unit accounting
of the DMA engine's placement moved into ``bnv_dma_merge`` and
``bnv_dma_units``, and ``--like dma:control,dma:control`` with seed 20265
drew two lines in their place, numbered M67 and M68. M67 marks every merge
entry valid in reset, and M68 writes a slot's read count in cycles without
a placed read. Both are run against ``H2cPlacementTest``, chosen before
their runs from what each line does. M10's line moved but did not change.
``scripts/mutants_run.py --ids M10,M67,M68`` was run on this change alone,
not in a full ``make mutants``, and ``H2cPlacementTest`` kills all three.

The results below are from ``make mutants`` (four at once) in ``.ci/run``
on this tree in a fresh clone, after ``make test``: 25 rows are killed, 3
are proved equivalent (M08, M17, M36), 2 are waived (M02, M27) and none is
open, with no other survivor. The unit rows were then given the test of
their testbench that catches them and run again with
``scripts/mutants_run.py --ids``, and each named test kills its row. Three
first choices did not and were replaced: ``prp1_only`` for M07,
``crc_reference`` for M18 (it checks only the Python CRC) and ``AllocTest``
for M32.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Unit
     - Kind
     - Result
   * - M01
     - regs
     - control
     - killed by ``EnableTest`` (the BAR0 write to the MSI-X table stalls
       until the cycle watchdog fires)
   * - M02
     - regs
     - data
     - survived, waived: reset value of the write-burst size register, which
       is loaded on every accepted AW before a beat uses it
   * - M04
     - arb
     - data
     - killed by ``DoorbellTest``
   * - M06
     - cmd
     - data
     - killed by ``PrpOffsetRejectTest``, in which the Read and Compare
       would reach the back end
   * - M08
     - walk
     - data
     - survived, proved equivalent by eqy (the mutant widens the zero
       padding of a compare)
   * - M10, M67, M68
     - dma
     - data, control, control
     - killed by ``H2cPlacementTest`` of ``test_dma.py``
   * - M13
     - sched
     - control
     - killed by ``ErrorCompletionTest``, whose timed-out read then never
       completes
   * - M14
     - sched
     - data
     - killed by ``UnitCountTest`` (``UNITS_ISSUED`` counts down)
   * - M17
     - pi
     - control
     - survived, proved equivalent by eqy
       (``scripts/mutant_equiv.py --id M17 --top bnv_pi_core``). The default
       value that the mutant changes is overwritten for every bit in the
       same block.
   * - M18
     - pi
     - data
     - killed by ``insert_then_check`` of ``test_pi.py``
   * - M21, M22
     - exc
     - control, data
     - killed by ``ErrorCompletionTest``
   * - M24
     - sched
     - control
     - killed by ``ReadWriteTest``, through the reset checker's
       ``a_no_ready_in_reset`` on the xerr stream in the first reset cycle.
       The internal ready is constant one, so the mutant raises
       ``o_xerr_ready`` only while ``rst_n`` is low. ``xerr_reset prove``
       in ``make formal`` still shows that the walker's segment stage, the
       only receiver of that ready, gives the same handshakes and offered
       payloads either way.
   * - M25
     - sched
     - control
     - killed by ``ReadWriteTest``
   * - M26
     - trk
     - control
     - killed by ``WalkerSmallestFirstTest`` of ``test_trk.py``
   * - M27
     - exc
     - data
     - survived, waived: reset value of the watchdog's free-running time,
       which is only used in differences of two readings
   * - M29
     - trk
     - data
     - killed by ``LookupMarkTest`` of ``test_trk.py``
   * - M31
     - arb
     - control
     - survived ``SqDeleteTest``, killed by ``HostReadErrorTest``, which now
       checks the busy bit after an SQE fetch error drops its SQEs
   * - M32
     - buf
     - control
     - killed by ``RateTest`` of ``test_buf.py``
   * - M33
     - buf
     - data
     - survived ``test_buf.py::test_buf`` until ``BankMapTest`` was added,
       killed by it. The mutant subtracts the slot's stagger instead of
       adding it, which keeps data correct but moves words to other banks,
       so two ports meet on a RAM in other cycles than the interface's map
       says (see below).
   * - M34
     - cmd
     - control
     - killed by ``AbortIdleTest`` (an assertion on the Abort state after a
       controller reset)
   * - M35
     - trk
     - control
     - killed by ``DsmWorkedExamplesTest`` of ``test_trk.py``
   * - M36
     - trk
     - data
     - survived ``test_trk.py::test_trk`` and ``BackendFlagTest``, proved
       equivalent by a sequential miter of ``bnv_trk_dsm`` (see below)
   * - M37
     - trk
     - data
     - killed by ``DramEventsTest`` of ``test_trk.py``
   * - M38
     - trk
     - data
     - killed by ``LookupMarkTest`` of ``test_trk.py``
   * - M40
     - walk
     - control
     - killed by ``prp1_only`` of ``test_walk.py``. A one-page PRP unit
       then reserves 63 extents of the 32 in its lane's FIFO, so the lane
       never takes it and the cycle watchdog fires.
   * - M63
     - cpl
     - control
     - killed by ``CqFullMsixTest`` (no completion leaves the first stage)
   * - M64
     - cpl
     - data
     - survived ``CqFullMsixTest``, proved equivalent by a sequential
       miter of ``bnv_cqe_build`` (see below)

Equivalence proofs
------------------

``scripts/mutant_equiv.py`` proves a survivor equivalent to the product. It
copies ``rtl/`` twice under ``build/``, applies the row's fault to the second
copy and compares the two in one of two ways:

- With eqy (the default), which matches the registers of both copies by
  name. This works when the mutant leaves every register's contents
  unchanged (M08, M17).
- With ``--miter``, a sequential miter in SymbiYosys for a mutant that
  changes a register's value while the outputs stay the same. The script
  renames the mutated module, lists the flops and memory words of the unit
  with Yosys, and writes a wrapper that drives both copies from the same
  inputs, resets them in the first cycle and starts them from the same
  state. It asserts that every output is equal in every later cycle and,
  as the relating invariant, that every register is equal except the ones
  given with ``--relate REG=EXPR``, where ``EXPR`` relates the two copies
  (``gold.`` and ``gate.``). The proof is k-induction with
  ``smtbmc bitwuzla`` at ``--depth``, so it holds for every input sequence
  of any length. Work files go to ``build/miter/<id>``.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Method
     - Result
     - Time
   * - M36
     - miter of ``bnv_trk_dsm``, k-induction depth 1, 63 registers and
       FIFO words related by equality and ``hint_sent_r`` by hand
     - proved equivalent (unbounded)
     - 11 s
   * - M64
     - miter of ``bnv_cqe_build``, k-induction depth 1, 155 registers and
       words (the 129 SQ heads among them) related by equality and
       ``b_cid_r`` by hand
     - proved equivalent (unbounded)
     - 54 s
   * - M33
     - not equivalent, see below
     - killed by ``BankMapTest``
     -

For M36 the relating invariant is that the two hint-sent flags are equal,
or both engines are idle with stage 4 empty. The flags differ only while
reset holds the engines idle (the mutant's flag is set, the product's is
clear). In the first cycle out of reset stage 4 is empty, so the sink
advances and clears both flags before a job can start. A hint is only due
in pass 2, so ``o_hint_valid`` never differs. The command is

.. code-block:: bash

   scripts/mutant_equiv.py --id M36 --top bnv_trk_dsm --miter --depth 1 \
     --relate "hint_sent_r=(gold.hint_sent_r == gate.hint_sent_r) || ((gold.state_r == 3'd0) && !gold.s4_valid_r)"

Run at depth 2 without ``--relate``, the miter fails in its base case at
step 1, where the flags first differ, which shows that the register
equalities are checked. The induction also succeeds with the flags left
unrelated (``--relate "hint_sent_r=1'b1"``), because equal outputs in the
assumed cycle already rule out the one state in which the flags could
matter. The walker mutant M26, which the
tracker testbench kills, fails the miter's base case at step 5 (depth 8),
where its sweep registers first differ.

For M64 the relating invariant is that the two CID registers of the state
stage are equal or the stage is empty. The register is loaded whenever an
entry moves into the stage, and the CQE register after it takes the CID
only as a valid entry leaves, so the reset value never reaches a port. The
command is

.. code-block:: bash

   scripts/mutant_equiv.py --id M64 --top bnv_cqe_build --miter --depth 1 \
     --relate "b_cid_r=(gold.b_cid_r == gate.b_cid_r) || !gold.b_valid_r"

Run at depth 2 without ``--relate``, this miter fails in its base case at
step 1 on the assertion that the two CID registers are equal.

M33 is not equivalent at the ports of ``bnv_data_buf``. The interface
places data word ``w`` of slot ``s`` in bank ``(w + r(s)) mod 64``, and
``ready`` follows from which ports meet on one bank. The mutant's map
``(w - r(s)) mod 64`` puts other pairs of words in one bank. The shortest
failing case:

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected
     - Seen with the mutant
   * - In one cycle, ``brd`` reads slot 2 word 0 and ``crd`` reads slot 0
       word 16, both words written before. Both are in bank 16.
     - ``brd`` is accepted, ``crd`` waits one cycle
     - both accepted in the same cycle (slot 2 word 0 is in bank 48)

``BankMapTest`` in the buffer testbench offers 48 read pairs on ``brd`` and
``crd`` in single cycles, half of them on one bank by the interface's map,
and checks for every pair that ``crd`` is accepted one cycle after ``brd``
exactly when the two words share a bank. Its expected banks come from the
map in the interface document, computed in Python.

Run time
--------

Each row's CPU time is that of its whole process tree: for a unit row the
lint of the mutated ``bnv_top``, the unit build and the named test. The
unit rows, run two at a time on a shared machine, took the times below.

.. list-table::
   :header-rows: 1

   * - Rows
     - Test
     - CPU time per row
   * - M40
     - ``prp1_only``
     - not measured on its case alone (16 s build and 285 s test on the
       whole testbench)
   * - M08 (survivor, whole testbench)
     - ``test_walk.py``
     - 128 s
   * - M10, M67, M68
     - ``H2cPlacementTest``
     - 124, 141 and 149 s
   * - M17 (survivor, whole testbench)
     - ``test_pi.py``
     - 60 s
   * - M18
     - ``insert_then_check``
     - 52 s
   * - M26
     - ``WalkerSmallestFirstTest``
     - 89 s
   * - M29, M38
     - ``LookupMarkTest``
     - 84 and 180 s
   * - M32
     - ``RateTest``
     - 124 s
   * - M33
     - ``BankMapTest``
     - 93 s
   * - M35
     - ``DsmWorkedExamplesTest``
     - 175 s
   * - M37
     - ``DramEventsTest``
     - 79 s

The 14 unit rows take 27 minutes of CPU time together. On the whole
testbench, M07 and M35 had taken about 10 and 12 minutes each, because
every test of the bench ran. When top-level rows were built with the
coverage options at ``-Os``, and before the sources were named relative to
the build folder, a top-level row took 47 to 187 s to build and 4 to 153 s
to test. With the unoptimized builds, rows M19, M13 and M24 took 23, 100
and 75 s of CPU time each, build and test together, after a reference build
of 93 s. ``.ci/run`` runs the mutants beside the
tests at a lower priority, so they take the cores that the tests leave
idle.
