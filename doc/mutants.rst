Mutants
=======

The mutants are deliberate test bugs. Each one is a one-line fault that
``scripts/mutants_run.py`` applies to a copy of ``rtl/`` under
``build/mutants/``, never to the product, and runs against the test named
for its unit. ``scripts/mutants_draw.py`` drew the 30 lines once with
``shuf`` (seed 20261), one control and one data line from each unit and the
rest split so that 15 are control logic, and took each line's fault from a
fixed list of operators (``==``, ``!=``, ``&&``, ``||``, ``+``, ``-``, ``<``,
``>``, ``>=``, ``1'b1``, ``1'b0``, ``!``, ``&``, ``|``, ``'0``). The table,
``dv/mutants/mutants.tsv``, was committed before any run. A row leaves it
only if it does not build or its line is gone, and later draws only add
rows.

A mutant is killed when its test fails, including by the testbench's cycle
watchdog. A build error or a wall-clock time-out is no kill. A survivor needs
a new test or an equivalence proof by eqy (``scripts/mutant_equiv.py``), and
at most two are waived with a reason. ``dv/mutants/survivors.tsv`` lists
every survivor that is proved, waived or still open.

``make mutants`` runs the 15 mutants of the units with their own
testbenches (walker, protection engine, DMA engine, data buffer and
tracker) and is part of CI. ``make mutants-top`` runs the 15 mutants of the
units that are tested at the top level. Each of those needs its own
top-level build, and it has not been run yet.

Results
-------

The results below are from ``make mutants`` in a CI run of the final tree
(8 killed, 7 survivors proved equivalent, waived or open, none unaccounted
for).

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
     - survived. The default value that the mutant changes is overwritten
       for every bit in the same block. The eqy proof was still running when
       this table was written, so the mutant is open.
   * - M18
     - pi
     - data
     - killed by ``test_pi.py::test_pi``
