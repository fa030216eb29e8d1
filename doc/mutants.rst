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
a new test.

Running the mutants
-------------------

``make mutants`` runs all 30 rows and is part of CI. ``make mutants-unit``
and ``make mutants-top`` run the 15 rows of the units with their own
testbenches (walker, protection engine, DMA engine, data buffer and
tracker) and the 15 rows of the units tested at the top level (register
file, arbiter, command table, scheduler, completion engine and exception
path). You can run single rows with
``scripts/mutants_run.py --ids M03,M13``.

For each row the script does the following:

1. It copies ``rtl/`` and finds the row's line by its old text, because
   edits above the line move it. When several lines carry the same text,
   the one nearest the recorded line number is mutated and the script
   says so. A row whose text is gone is reported as "line gone".
2. It builds the mutant. A top-level row gets its own Verilator build of
   the testbench, with the same options as ``make test``. A unit row is
   first linted as part of ``bnv_top`` and then built by its testbench. A
   mutant that does not build is reported as such and is never a kill.
3. It runs the catching test only, under a wall-clock limit of 30 minutes.

A mutant is killed when its test fails and the cocotb results show a
failing test, including a failure raised by the testbench's cycle
watchdog or by an assertion in the RTL. A time-out, a crash without a test
result, a build error and a missing line are never kills. The run fails
when a mutant survives without an entry in ``dv/mutants/survivors.tsv``,
when a row's line is gone or a row does not build (the row must then
leave the table), or when a row could not be run. ``survivors.tsv`` lists
every survivor that is proved equivalent, waived (at most two in the whole
table) or still open.

The Makefile points ``OBJCACHE`` at ``ccache`` when it is installed, and
``.ci/run`` installs it. The top-level build of ``make test`` fills the
cache, so a mutant build compiles only the files that its changed line
touches (6 of 28 for M19) and reuses the other objects. The build is
otherwise the one that the tests use, with the same ``--assert`` and
optimization options, so a mutant is simulated exactly as the product is.
``MUTANT_JOBS`` defaults to half the cores, because every top-level build
compiles with two jobs.

Results
-------

The unit rows are from ``make mutants`` in CI before the top-level rows
joined it. The top-level rows were run on the RTL of this tree with
``scripts/mutants_run.py --units regs,arb,cmd,sched,cpl,exc --jobs 2``
(``make mutants-top MUTANT_JOBS=2``), and the four rows that got a new
catching test were run again with ``--ids M03,M06,M13,M14``. Of the 15
top-level rows, 11 are killed and 4 are open. In the whole table 19 rows
are killed, 2 are proved equivalent (M08, M17), 2 are waived (M16, M30) and
7 are open (M02, M12, M20, M24, M26, M27, M28). ``scripts/mutant_equiv.py``
runs a quick SAT check on each eqy partition before the SymbiYosys proof. The mutants that eqy cannot
prove are reset values and a reset gate, because eqy compares next-state
logic, which such a mutant changes even when no output can tell.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Unit
     - Kind
     - Result
   * - M07
     - walk
     - control
     - killed by ``test_walk.py::test_walk``
   * - M08
     - walk
     - data
     - survived, proved equivalent by eqy (the mutant widens the zero
       padding of a compare)
   * - M09, M10, M23
     - dma
     - control, data, control
     - killed by ``test_dma.py::test_dma``
   * - M11
     - buf
     - control
     - killed by ``test_dma.py::test_dma``
   * - M12
     - buf
     - data
     - survived. The loop bound mutant adds an iteration that writes a bank
       index past the array, which simulation and synthesis ignore. The eqy
       proof was still running when this table was written, so the mutant is
       open.
   * - M15, M29
     - trk
     - control
     - killed by ``test_trk.py::test_trk``
   * - M16
     - trk
     - data
     - survived, waived: reset value of the cache's current-operation
       register, which is loaded before every read
   * - M26
     - trk
     - control
     - survived, open: the walker then retires an entry that is not the
       smallest. No test observes the walker's choice yet.
   * - M28
     - trk
     - data
     - survived, open: the extra loop iteration in a reset block writes an
       index past the array. eqy crashed while partitioning the tracker
       cache, so no proof exists.
   * - M30
     - trk
     - data
     - survived, waived: reset value of the cache's path-zero flag, which is
       written at the start of every walk
   * - M17
     - pi
     - control
     - survived, proved equivalent by eqy in 11 minutes
       (``scripts/mutant_equiv.py --id M17 --top bnv_pi_core``). The default
       value that the mutant changes is overwritten for every bit in the
       same block.
   * - M18
     - pi
     - data
     - killed by ``test_pi.py::test_pi``
   * - M01
     - regs
     - control
     - killed by ``EnableTest`` (the BAR0 write to the MSI-X table stalls
       until the cycle watchdog fires)
   * - M02
     - regs
     - data
     - survived, open: reset value of the write-burst size register, which
       is loaded on every accepted AW before a beat uses it
   * - M03
     - arb
     - control
     - survived ``DoorbellTest``, killed by the new ``QueueBusyTest``
       (BUSY stays set after the last completion)
   * - M04
     - arb
     - data
     - killed by ``DoorbellTest``
   * - M05
     - cmd
     - control
     - killed by ``ErrorCompletionTest`` (line 86, the nearer of two lines
       with its text)
   * - M06
     - cmd
     - data
     - survived ``ErrorCompletionTest``, because the walker returns the same
       status. Killed by the new ``PrpOffsetRejectTest``, in which the Read
       and Compare reach the back end.
   * - M13
     - sched
     - control
     - survived ``ReadWriteTest``, which has no back-end timeout. Killed by
       ``ErrorCompletionTest``, whose timed-out read then never completes.
   * - M14
     - sched
     - data
     - survived ``ReadWriteTest``, killed by the new ``UnitCountTest``
       (``UNITS_ISSUED`` counts down)
   * - M19
     - cpl
     - control
     - killed by ``CqFullMsixTest`` (line 164, the nearer of two lines with
       its text)
   * - M20
     - cpl
     - data
     - survived, open: the timer sweep skips an expired vector when another
       vector's CQE arrives in that cycle, so its message comes one sweep
       (130 cycles) later. That breaks the interface bound only when the
       first entry came within about 130 cycles after a quarter step.
   * - M21, M22
     - exc
     - control, data
     - killed by ``ErrorCompletionTest``
   * - M24
     - sched
     - control
     - survived, open: the internal ready is constant one, so the mutant
       changes ``o_xerr_ready`` only during reset, when the walker is in
       reset too. It is equivalent at ``bnv_top``, which is too large for
       eqy.
   * - M25
     - sched
     - control
     - killed by ``ReadWriteTest``
   * - M27
     - exc
     - data
     - survived, open: reset value of the watchdog's free-running time,
       which is only used in differences of two readings

Run time
--------

In the top-level run above the machine had eight cores shared with other
jobs (load average 22 to 31). A top-level mutant took 90 to 795 s to build
and 12 to 965 s to test, and the 15 rows took 60 minutes at two at a time.
The longest test was M01's, which hangs until the 200,000-cycle watchdog of
``EnableTest`` fires.
