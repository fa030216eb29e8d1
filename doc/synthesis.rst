Synthesis and timing
====================

The design is synthesized for ASAP7 with the stock OpenROAD flow scripts and
timed with OpenSTA against one 575 MHz clock (1.739 ns) at the slow (WC) and
fast (BC) corners. Synthesis runs bottom up: each unit is synthesized alone
with its own ports as the boundary, and the top is then synthesized with
every unit as a black box. The top-level netlist is linked with the unit
netlists and timed as a whole, so the paths between units are timed as well
as those inside them. Memories of 4,096 bits and more are mapped onto the
platform's SRAM and register-file macros inside the two RAM wrappers, and
everything else is standard cells.

Running the flow
----------------

You need Yosys, OpenROAD, OpenSTA and Verilator on the path and
``FLOW_HOME`` pointing at the ``flow`` folder of OpenROAD-flow-scripts.

.. list-table::
   :header-rows: 1

   * - Command or variable
     - What it does
   * - ``make synth``
     - Checks the macro-mapped RAM wrappers in Verilator, synthesizes every
       unit and the top, times each of them and the linked top at both
       corners, and writes ``build/syn/summary.txt``. It fails if a run
       fails, runs past its time limit or leaves a report missing.
   * - ``BNV_SYNTH_BLOCKS="<modules>"``
     - Synthesizes only the listed units (or ``bnv_top``) again. The
       others must have a netlist from an earlier run. Every block is
       timed again either way.
   * - ``BNV_STA_ONLY=1``
     - Times the existing netlists again without synthesizing.
   * - ``BNV_SYNTH_JOBS``, ``BNV_SYNTH_CORES``, ``BNV_SYNTH_TIMEOUT``
     - Runs at a time (2), cores per run (2) and the limit of one run in
       seconds (1800).
   * - ``make pnr``, ``BNV_TOP=<unit>``
     - Lays out the units one after another (or only the one named) and
       checks every layout, see `Layout`_.
   * - ``make gls``, ``BNV_GLS_TOP=<unit>``
     - Simulates the synthesized netlists from unknown values in Icarus
       Verilog, see `Gate-level check`_.

The units, their black boxes and the submodules that each unit keeps are
listed in ``syn/config.mk``, the one configuration of every run, and the
constraints are in ``syn/bnv_top.sdc``. The protection engine is
synthesized as ``bnv_pi_rd`` and ``bnv_pi_wr``, which are black boxes in
``bnv_be_sched``. Yosys runs with ``-noabc`` (so adders are not turned into
ripple chains) and with ``-noshare``, because the SAT-based operator
sharing ran for over 25 minutes on the full design without finishing.

Inside a unit, the submodules listed in ``syn/config.mk`` keep their
boundary (``syn/keep.tcl``), so ABC maps each of them on its own. Only
modules that belong to one unit are kept, because the unit netlists are
read together and a module name must be defined once. The flow stops each
run at the Yosys netlist and does not build the OpenROAD database.

Each block has a folder ``build/syn/<module>/`` with the flow's work area
and these files:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``status``, ``time.txt``, ``load.txt``
     - Outcome of the run (``done``, ``failed`` or ``timeout``), wall time
       in seconds and peak memory in KiB, and ``uptime`` once a minute
   * - ``stats.txt``, ``structures.txt``
     - Cells, flops, area and macros of the block, without the units
       below it, and cells by kept submodule and flops by register array
   * - ``slack.txt``
     - Worst setup and hold slack and total negative setup slack per corner
   * - ``setup_wc.txt``, ``setup_bc.txt``, ``hold_bc.txt``, ``hold_wc.txt``
     - The 20 worst paths (one per bus and pair of cells) with their slack,
       logic levels, largest fanout and start and end units
   * - ``setup_wc_units.txt``, ``hold_bc_units.txt``
     - Failing endpoints (up to 10,000) counted by the pair of units that
       their worst path joins
   * - ``path_*.rpt``, ``drv.rpt``
     - The worst path of each kind in full, and slew, capacitance and
       fanout violations

Constraints
-----------

Every port except ``clk`` is a data port on the same clock, and each has a
separate minimum and maximum delay.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - Clock period
     - 1739 ps
     - 575 MHz
   * - Setup uncertainty
     - 30 ps
     - Jitter and skew before the clock tree is built
   * - Hold uncertainty
     - 10 ps
     - Skew before the clock tree is built
   * - Input delay, maximum
     - 522 ps (30 % of the period)
     - The PCIe bridge, DRAM controller, firmware port and FTL launch from a
       flop and add some logic before the port
   * - Input delay, minimum
     - 50 ps
     - Clock-to-output of a neighbour's flop at the fast corner
   * - Output delay, maximum
     - 522 ps (30 % of the period)
     - The neighbour adds some logic before its capturing flop
   * - Output delay, minimum
     - -20 ps
     - The neighbour's capturing flop needs 20 ps of hold with no wire delay
   * - Port delay reference
     - Clock pin of the block's first flop by name (``-reference_pin``)
     - In the chip every neighbour's flop is on the same balanced clock
       tree, so it launches and captures late by the same insertion delay
       as the block's own flops, at each corner

Every port delay is measured from the clock as it arrives at one flop of
the block rather than from the ``clk`` port. Before the clock tree is built
the clock is ideal and that pin sees the edge at time zero, as the port
does. After clock-tree synthesis the pin sees the tree's insertion delay,
so a neighbour's launch and capture move with the block's own flops and an
input registered without logic keeps the 50 ps minimum delay as its hold
margin. The SDC picks the first clock pin of a standard-cell flop by name,
leaving out macros, and the flow writes that pin into every later SDC. Any
other flop of the block would do, because the tree is balanced and the
reference pin differs from the capturing flops only by their skew. A
virtual clock with a fixed source latency was not used, because one
latency fits only one corner, and the insertion delay of a buffer chain at
WC is about twice that at BC (299 ps against 148 ps for eight ``BUFx4``
stages in OpenSTA).

The synthesis timing of ``make synth`` keeps its meaning. The completion
engine's netlist from ``make synth``, timed by ``syn/sta.tcl`` once with
the port delays taken from the ``clk`` port and once from the reference pin,
gave the same slack summary, path lists and failing-endpoint counts at both
corners. Only the full path reports change, where the reference pin is
listed as the start of the port's external delay.

The synthesized netlist is timed with ideal clocks and no wire parasitics.
The reset input ``rst_n`` is excluded from that timing only, because its net
is not buffered until the floorplan step and its tens of thousands of loads
would hide every other path. The layout timing in ``make pnr`` includes it.
There is no other timing exception.

No other net is buffered before placement either, so a path through a net
with hundreds of loads is slower here than it will be after the placement
repair. The path lists give the largest fanout on each path so that you can
tell these paths apart. Hold is checked with ideal clocks, so a flop wired
straight to a macro pin fails by a few ps until the hold repair after clock
tree synthesis.

Memory macros
-------------

``bnv_ram_sp`` and ``bnv_ram_1r1w`` keep their ports and behaviour in every
build. Without ``BNV_ASAP7_MACROS`` they are flop arrays for simulation.
With it, an array of fewer than 4,096 bits stays in flops, and an array of
4,096 bits or more is tiled onto macros as follows:

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macro
     - Tiling
   * - ``bnv_ram_sp``
     - ``fakeram7_64x256`` when the depth is at most 64, otherwise
       ``fakeram7_256x256`` (one port, no write mask)
     - 64 or 256 rows by 256 bits per tile
   * - ``bnv_ram_1r1w``
     - ``fakeregfile_64x64`` when the depth is at most 64, otherwise
       ``fakeregfile_128x64``
     - 64 or 128 rows by 64 bits per tile, write mask tied high

Depth tiles are selected by the upper address bits, and the read tile is
registered with the read so that the outputs are combined by an AND-OR after
the macros. A last partial depth tile of at most 1,024 bits is kept in flops
rather than in a mostly empty macro (the 129-entry queue tables use this).
Note that the tile select adds a few gate levels after the macro
clock-to-output (218 ps in the macro views).

The behaviour that the units rely on, and that every macro must provide, is:

- a read returns the word one cycle after the request;
- the read data holds while no read is requested, and in ``bnv_ram_sp`` also
  during a write;
- in ``bnv_ram_1r1w``, a read and a write to the same row in one cycle return
  the old word.

The macro views do not model a read-write collision, so a real register file
must be ordered with read-before-write behaviour. The macro simulation models
in ``syn/models/`` behave as listed, and ``syn/macros.f`` adds them to a build
compiled with ``+define+BNV_ASAP7_MACROS``. ``make synth`` first runs
``syn/check/bnv_ram_check.sv`` in Verilator, which drives random reads, writes
and collisions into fourteen wrapper shapes (single tile, many tiles, spare
rows in flops, spare tile, flops only, the smallest macro array, and one or
two shallow single-port tiles) and compares every read with a reference
array.

The mapping choices below were made on area, from the macro views (area of
one ``fakeram7_256x256`` 2,793 um\ :sup:`2`, ``fakeram7_64x256``
1,556 um\ :sup:`2`, ``fakeregfile_128x64`` 281 um\ :sup:`2`,
``fakeram7_2048x39`` 3,387 um\ :sup:`2`):

.. list-table::
   :header-rows: 1

   * - Array
     - Mapping
     - Reason
   * - Tracker cache, four banks of 64 x 256
       (``u_alloc_tracker.u_cache.g_bank[*].u_lines``)
     - One ``fakeram7_64x256`` per bank
     - A 256-deep macro per bank left three quarters of it empty. The four
       banks now take 6,224 um\ :sup:`2` instead of 11,172.
   * - Posted-write table, 1,024 x 61 (``u_host_dma.u_wr.u_write_table``)
     - Eight ``fakeregfile_128x64``, 95 % of their bits used
     - The table is read and written in the same cycle, so it needs the
       two-port register file. ``fakeram7_2048x39`` has one port, and two
       of them side by side would be half empty and three times the area.
   * - Watchdog start times, 128 x 32 (``u_exc.u_wdog.u_start_ram``)
     - One ``fakeregfile_128x64``
     - In flops the 4,096 bits cost a write enable per bit and a 128-way
       read mux. Half the macro width is unused.
   * - CQ head and free count, 129 x 32 (``u_cpl_engine.u_cq_state.u_ptr``)
     - One ``fakeregfile_128x64`` and one row in flops
     - Replaces the per-CQ flops of the completion engine, see below.
   * - CQ word, 129 x 94 (``u_cpl_engine.u_cq_state.u_cq``)
     - Two ``fakeregfile_128x64`` and one row in flops
     - Base address, SIZE, IV, IEN, tail and phase in one word, so the CQE
       lookup reads one RAM. 34 bits of each macro row are unused.
   * - SIZE and tail copy, 129 x 32 (``u_cpl_engine.u_cq_state.u_view``)
     - One ``fakeregfile_128x64`` and one row in flops
     - A second read port of ``u_cq`` for the doorbell and reservation
       paths.

RAM instances
~~~~~~~~~~~~~

The instances were listed from the elaborated design (Yosys ``read_slang``
with both wrappers as black boxes). The macro counts of the walker, data
buffer, completion engine and exception path were confirmed in their
netlists from ``make synth``.

.. list-table::
   :header-rows: 1

   * - Instance
     - Wrapper
     - Depth x width
     - Mapping
   * - ``u_data_buf.g_bank[0..64].u_ram`` (65 banks)
     - sp
     - 256 x 256
     - 1 ``fakeram7_256x256`` each
   * - ``u_alloc_tracker.u_cache.g_bank[0..3].u_lines`` (4 banks)
     - sp
     - 64 x 256
     - 1 ``fakeram7_64x256`` each
   * - ``u_walker.u_ctx_ram``
     - 1r1w
     - 4096 x 318
     - 160 ``fakeregfile_128x64``
   * - ``u_walker.g_lane[0..7].u_lane.u_resolve.u_desc.u_frame_ram`` (8
       lanes)
     - 1r1w
     - 64 x 256
     - 4 ``fakeregfile_64x64`` each
   * - ``u_cmd_table.u_queue.u_ram``
     - 1r1w
     - 4096 x 175, before the per-command storage change 4096 x 504
     - 96 ``fakeregfile_128x64``, before 256, by the tiling rule above. No
       netlist has confirmed it yet.
   * - ``u_cmd_table.u_cpl.u_context``
     - 1r1w
     - 4096 x 107, unchanged
     - 64 ``fakeregfile_128x64``
   * - ``u_cmd_table.u_tag_pool.u_free_list``
     - 1r1w
     - 4096 x 12
     - 32 ``fakeregfile_128x64``
   * - ``u_cmd_table.u_key_table.u_keys``
     - 1r1w
     - 1024 x 192
     - 24 ``fakeregfile_128x64``
   * - ``u_host_dma.u_rd.u_land.u_ram``
     - 1r1w
     - 512 x 268
     - 20 ``fakeregfile_128x64``
   * - ``u_host_dma.u_rd.u_fetch_rob.u_ram``
     - 1r1w
     - 512 x 256
     - 16 ``fakeregfile_128x64``
   * - ``u_host_dma.u_rd.u_list_rob.u_ram``
     - 1r1w
     - 256 x 256
     - 8 ``fakeregfile_128x64``
   * - ``u_host_dma.u_wr.u_write_table``
     - 1r1w
     - 1024 x 61
     - 8 ``fakeregfile_128x64``, by the tiling rule above. No netlist has
       confirmed it yet.
   * - ``u_host_dma.u_place.u_carry_ram``
     - 1r1w
     - 128 x 288
     - 5 ``fakeregfile_128x64``
   * - ``u_be_sched.u_ctl.u_dsm_ram``
     - 1r1w
     - 256 x 114
     - 4 ``fakeregfile_128x64``
   * - ``u_be_sched.u_lookahead.u_ring_ram``
     - 1r1w
     - 128 x 170
     - 3 ``fakeregfile_128x64``
   * - ``u_be_sched.u_rd_path.u_ctx_ram``
     - 1r1w
     - 128 x 91
     - 2 ``fakeregfile_128x64``
   * - ``u_be_sched.u_wr_path.u_ctx_ram``
     - 1r1w
     - 128 x 91
     - 2 ``fakeregfile_128x64``
   * - ``u_cpl_engine.u_msix_table.u_table``
     - 1r1w
     - 129 x 96
     - 2 ``fakeregfile_128x64`` and 1 row in flops
   * - ``u_be_sched.u_trk.u_trk_ram``
     - 1r1w
     - 128 x 49
     - 1 ``fakeregfile_128x64``
   * - ``u_host_dma.u_place.u_ctx_ram``
     - 1r1w
     - 128 x 34
     - 1 ``fakeregfile_128x64``
   * - ``u_cpl_engine.u_cq_state.u_cq``
     - 1r1w
     - 129 x 94
     - 2 ``fakeregfile_128x64`` and 1 row in flops
   * - ``u_sq_arb.u_base_hi``
     - 1r1w
     - 129 x 32
     - 1 ``fakeregfile_128x64`` and 1 row in flops
   * - ``u_exc.u_wdog.u_start_ram``
     - 1r1w
     - 128 x 32
     - 1 ``fakeregfile_128x64``
   * - ``u_cpl_engine.u_cq_state.u_ptr``
     - 1r1w
     - 129 x 32
     - 1 ``fakeregfile_128x64`` and 1 row in flops
   * - ``u_cpl_engine.u_cq_state.u_view``
     - 1r1w
     - 129 x 32
     - 1 ``fakeregfile_128x64`` and 1 row in flops
   * - ``u_alloc_tracker.u_cache.u_park.u_ops``
     - 1r1w
     - 32 x 117
     - flops
   * - ``u_sq_arb.u_info``
     - 1r1w
     - 129 x 24
     - flops
   * - ``u_cpl_engine.u_cq_state.u_map``
     - 1r1w
     - 129 x 8
     - flops
   * - ``u_sq_arb.u_base_lo``
     - 1r1w
     - 129 x 20
     - flops
   * - ``u_cpl_engine.u_cqe_build.u_sqhead``
     - 1r1w
     - 129 x 16
     - flops
   * - ``u_cpl_engine.u_coalesce.u_stamp``
     - 1r1w
     - 129 x 11
     - flops
   * - ``u_cpl_engine.u_coalesce.u_count``
     - 1r1w
     - 129 x 8
     - flops


Results
-------

The seven units with a result below were synthesized by ``make synth`` with
``BNV_SYNTH_BLOCKS`` set to them and ``bnv_top``, two runs at a time with
two cores each, on the RTL of this tree. The same eight-core machine ran a
layout on four cores and other builds and simulations, so its load was far
past its core count and the run times are not run-time figures. Load is the
one-minute load average, sampled with ``uptime`` once a minute during each
run. Setup slack is at WC, hold slack at BC and WC, and all slacks are in
ps. TNS is the total negative setup slack at WC. Cells, flops and area are
those of the unit alone, without the units below it, and the flops do not
include macros. Peak memory is that of the largest process of the run.
The completion engine's first row is a later run of the engine alone
(``BNV_SYNTH_BLOCKS=bnv_cpl_engine BNV_SYNTH_NO_STA=1 BNV_SYNTH_JOBS=1
make synth``, two cores) after its CQ state moved into RAM, beside other
simulations, so it has no timing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um\ :sup:`2`)
     - Macros
     - WC setup WNS / TNS
     - Hold WNS, BC / WC
     - Run time, peak memory
     - Load
   * - ``bnv_cpl_engine`` (CQ state in RAM)
     - 60,001
     - 9,575
     - 9,713
     - 6 ``fakeregfile_128x64``
     - not timed
     - not timed
     - 20.2 min, 0.22 GiB
     - 21 to 31 (mean 24)
   * - ``bnv_cpl_engine`` (CQ state in flops)
     - 122,126
     - 16,777
     - 16,658
     - 4 ``fakeregfile_128x64``
     - +100.5 / 0
     - -10.0 / -10.0
     - 18.0 min, 0.35 GiB
     - 19 to 35 (mean 26)
   * - ``bnv_sq_arb`` (fetch return not registered)
     - 165,426
     - 24,593
     - 22,151
     - 1 ``fakeregfile_128x64``
     - -92.4 / -7,333.8
     - -10.0 / -10.0
     - 22.6 min, 0.56 GiB
     - 19 to 31 (mean 24)
   * - ``bnv_data_buf``
     - 108,907
     - 3,143
     - 191,062
     - 65 ``fakeram7_256x256``
     - +176.7 / 0
     - +13.6 / +22.6
     - 16.4 min, 0.51 GiB
     - 21 to 31 (mean 25)
   * - ``bnv_regs``
     - 17,584
     - 3,249
     - 2,438
     - none
     - +559.3 / 0
     - +13.2 / +48.2
     - 1.8 min, 0.17 GiB
     - 20 to 25 (mean 23)
   * - ``bnv_exc``
     - 13,499
     - 2,315
     - 2,122
     - 1 ``fakeregfile_128x64``
     - +730.3 / 0
     - -11.9 / -10.0
     - 1.3 min, 0.17 GiB
     - 20 to 25 (mean 23)
   * - ``bnv_pi_rd``
     - 11,712
     - 2,093
     - 1,717
     - none
     - +501.7 / 0
     - +25.4 / +51.6
     - 1.5 min, 0.17 GiB
     - 23 to 25 (mean 24)
   * - ``bnv_pi_wr``
     - 11,595
     - 2,093
     - 1,702
     - none
     - +485.2 / 0
     - +25.5 / +51.6
     - 1.4 min, 0.17 GiB
     - 21 to 25 (mean 23)
   * - ``bnv_walker`` (earlier tree, flat)
     - 333,865
     - 57,217
     - 90,765
     - 164 ``fakeregfile_128x64``
     - -1,531.4 / -3,433,936.0
     - -10.0 / -10.0
     - 30.7 min, 1.09 GiB
     - 8 to 29 (mean 20)
   * - ``bnv_cmd_table``
     - no result
     -
     -
     -
     -
     -
     - stopped at the 45 min limit, in ABC on ``bnv_cmd_queue`` for 41.6 min
     - 1.4 to 26.9 (mean 21)
   * - ``bnv_sq_arb`` (registered fetch return)
     - 167,351
     - 25,124
     - 22,459
     - 1 ``fakeregfile_128x64``
     - 103.7 / 0.0
     - -10.0 / -10.0
     - 13.5 min, 0.6 GiB
     - 4.7 to 13.0 (mean 9.0)
   * - ``bnv_host_dma``
     - no result
     -
     -
     -
     -
     -
     - stopped at the 45 min limit, in ABC on ``bnv_dma_place`` for 11 min
     - 1.4 to 26.9 (mean 21)
   * - ``bnv_be_sched`` (protection engine as black boxes)
     - no result
     -
     -
     -
     -
     -
     - stopped at the 45 min limit, in ABC on ``bnv_sched_ctl`` for 6 min, after 28 min of coarse passes
     - 1.4 to 26.9 (mean 21)
   * - ``bnv_alloc_tracker``
     - no result
     -
     -
     -
     -
     -
     - stopped at the 45 min limit, in ABC on its top module for 3 min, after 36 min of fine passes
     - 1.4 to 26.9 (mean 21)

``bnv_walker`` was not run again, because its RTL is being changed. Its row
is from a flat run (without kept submodules) by an earlier single-unit
script on an earlier tree. The command table, DMA engine, scheduler
and tracker were run by ``make synth`` with ``BNV_SYNTH_BLOCKS`` set to
these four, four runs at a time with two cores each, a limit of 2,700 s, and
their submodules kept. All four were stopped at the limit. The load of 21 on eight cores left each
single-threaded Yosys well under one core, so the times say where each run
was, not how long it needs. Peak memory is not known, because the limit
stopped each run before ``time`` could read the Yosys process. One of the
four reached 2.8 GB resident.

.. list-table::
   :header-rows: 1

   * - Unit
     - Where the run was at the limit
   * - ``bnv_cmd_table``
     - ``bnv_cmd_abort`` and ``bnv_cmd_cpl`` were mapped within 3.5 minutes.
       ABC then ran on ``bnv_cmd_queue`` (112,466 gates, the same count as the
       earlier run) for the remaining 41.6 minutes. The validator, key
       table, tag pool and namespace table were not reached.
   * - ``bnv_host_dma``
     - The coarse passes ended in under a minute. ABC had mapped
       ``bnv_dma_park`` and spent the last 11 minutes on ``bnv_dma_place``
       (51,836 gates). The read and write sides were not reached.
   * - ``bnv_be_sched``
     - The coarse passes took 28 minutes. ABC mapped the two back-end paths
       and the scheduler's own module, and spent the last 6 minutes on
       ``bnv_sched_ctl`` (99,238 gates). The lookahead, tracker and response
       blocks were not reached.
   * - ``bnv_alloc_tracker``
     - The coarse passes took 5 minutes and the fine passes before ABC (memory
       mapping, techmap and optimization) 36 minutes. ABC then spent 3
       minutes on the tracker's own module (16,116 gates), and none of its
       six kept blocks was reached.

Each of the four holds per-tag, per-context or per-slot state in flops that
a loop over every entry reads or writes in one cycle, which Yosys reports as
arrays with hundreds of ports:

.. list-table::
   :header-rows: 1

   * - Unit
     - Largest register arrays (entries x bits, read and write ports)
   * - ``bnv_cmd_table``
     - ``u_queue.u_ram`` 4,096 x about 520 (the whole command) on 32 depth
       tiles, whose read is a 32-way AND-OR per bit. ``u_queue.queued_r``
       and ``aborted_r``, 4,096 flops each, with three indexed writes and a
       4,096-way read. In the namespace table ``nsze_r`` 32 x 40 (98 read,
       49 write) and ``base_r`` 32 x 36 (97 read, 49 write).
   * - ``bnv_be_sched``
     - In ``bnv_sched_ctl`` ``status_r`` 256 x 13 (386 read, 384 write),
       ``count_r`` 256 x 9 (385 read, 512 write, one increment and two
       decrements a cycle by context number), ``sqid_r`` 256 x 8 (384 read,
       the cancel compare), and two 256-way priority picks. In
       ``bnv_sched_rsp`` ``status_r`` 128 x 13 (193 read, 192 write).
   * - ``bnv_host_dma``
     - In ``bnv_dma_place`` ``entry_data_r`` 16 x 256 (3 write, byte merge),
       ``unit_out_r`` 2 x 512 (3 read, 4 write) and ``unit_tag_r`` 128 x 12.
       In ``bnv_dma_park`` ``head_r`` and ``tail_r`` 128 x 8 (192 write
       each), and in ``bnv_dma_rd`` ``tag_base_r`` 128 x 9 (193 write).
   * - ``bnv_alloc_tracker``
     - In the tracker's own module a second copy of the namespace sizes and
       bases (``u_fmt.nsze_r`` 32 x 40 and ``u_fmt.base_r`` 32 x 36, 49 write
       each). In ``bnv_trk_pipe`` ``c2_lo_r`` and ``c2_hi_r`` 2 x 512 (3 read,
       3 write each), and in ``bnv_trk_dram`` ``pend_addr_r`` 16 x 40 (25
       read, a 16-way address compare).

After the dispatch queue was cut to the scheduler's fields,
``bnv_cmd_table`` was run again alone
(``BNV_SYNTH_BLOCKS=bnv_cmd_table BNV_SYNTH_NO_STA=1 BNV_SYNTH_JOBS=1 make
synth``, one core, 75-minute limit) at a machine load of 4 to 36 on eight
cores. ``bnv_cmd_queue`` then handed 83,228 gates to ABC, and the run
reached the limit after 69 minutes in ABC on it, so it has no result. Most of what
remains is the two 4,096-bit flop vectors of queued flags and Abort marks
(``doc/known_issues.rst``).

Top level
~~~~~~~~~

The top was linked from its own netlist (316 glue cells, 0.7 minutes at a
load of 20 to 21) and the netlists of the SQ arbiter, the completion
engine, the data buffer, the exception path and the register file, all
from the runs above, and timed by the STA step of ``make synth`` (2.7
minutes, 2.0 GB). The command table, walker, DMA engine, scheduler (with
the protection engine) and tracker have no netlist on this tree, so they
are black boxes, and no path into, out of or inside them is timed. A port
of a linked unit that is driven by a black box is not timed either, which
is why the SQ arbiter's failing input path from ``i_fetch_beat_entry``
(driven by the DMA engine) does not show here. The figures below are
therefore not a sign-off.

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup WNS
     - Setup TNS
     - Hold WNS
   * - WC
     - +138.7
     - 0
     - +37.9
   * - BC
     - +617.2
     - 0
     - -11.9

No setup endpoint fails at WC. Hold fails at BC at 39 endpoints in
``u_exc``, 14 in ``u_cpl_engine`` and 39 from ``u_regs`` to each of
``u_sq_arb`` and ``u_cpl_engine``, all of them a flop wired to a macro
address, data or enable pin with no gate between (0 levels, -6.9 to
-11.9 ps). The 12 worst setup paths at WC, one per bus and pair of cells,
are:

.. list-table::
   :header-rows: 1

   * - Slack
     - Levels
     - Fanout
     - Units
     - Startpoint to endpoint
   * - +138.7
     - 35
     - 10
     - ``u_sq_arb``
     - ``u_sq_arb/u_pick/o_qid[1]`` to ``u_sq_arb/u_base_lo.o_rdata[12]``
   * - +138.7
     - 35
     - 10
     - ``u_sq_arb``
     - ``u_sq_arb/u_pick/o_qid[1]`` to ``u_sq_arb/u_info.o_rdata[10]``
   * - +198.9
     - 22
     - 10
     - ``port`` to ``u_cpl_engine``
     - ``i_msix_enable`` to ``u_cpl_engine/u_coalesce/o_fire[83]``
   * - +224.3
     - 32
     - 10
     - ``u_sq_arb``
     - ``u_sq_arb/u_pick/o_qid[1]`` to ``u_sq_arb/u_base_hi.g_macro.g_spare.spare_rdata_r[22]``
   * - +271.8
     - 28
     - 10
     - ``u_sq_arb``
     - ``u_sq_arb/u_fetch_ctl/_10363_/CLK`` to ``u_sq_arb/busy_r[65][12]``
   * - +347.0
     - 26
     - 10
     - ``u_sq_arb``
     - ``u_sq_arb/u_fetch_ctl/c_ptr_r[2]`` to ``u_sq_arb/credits_r[6]``
   * - +373.3
     - 26
     - 10
     - ``u_sq_arb``
     - ``u_sq_arb/u_fetch_ctl/c_ptr_r[2]`` to ``u_sq_arb/credits_r[12]``
   * - +377.2
     - 17
     - 10
     - ``port`` to ``u_cpl_engine``
     - ``i_msix_enable`` to ``u_cpl_engine/u_msix_table/pba_r[101]``
   * - +381.0
     - 28
     - 10
     - ``u_sq_arb``
     - ``u_sq_arb/u_pick/o_qid[1]`` to ``u_sq_arb/u_base_hi.g_macro.g_row[0].g_col[0].g_128x64.u_macro/raddr_in[1]``
   * - +381.2
     - 27
     - 10
     - ``u_sq_arb``
     - ``u_sq_arb/u_fetch_ctl/_10363_/CLK`` to ``u_sq_arb/u_track.next_r[23]``
   * - +383.3
     - 26
     - 10
     - ``u_sq_arb``
     - ``u_sq_arb/u_fetch_ctl/_10363_/CLK`` to ``u_sq_arb/u_track.wait_r[26]``
   * - +386.7
     - 27
     - 10
     - ``u_sq_arb``
     - ``u_sq_arb/u_fetch_ctl/_10363_/CLK`` to ``u_sq_arb/u_track.pred_r[10][0]``

Structures
----------

ABC maps a unit's logic in one piece unless its submodules are kept, and
the speed script makes five delay-driven passes over it. Size alone does
not decide how long a module takes, because the data buffer's bank module,
mostly wide AND-OR steering, mapped in a few minutes, while the per-queue
and per-tag state of the command table did not. The runs marked as earlier
were made on an earlier tree or without kept submodules.

.. list-table::
   :header-rows: 1

   * - Unit
     - Gates into ABC in one module
     - Outcome
   * - ``bnv_alloc_tracker`` (earlier, flat)
     - 770,156
     - Still in ABC at 35 minutes
   * - ``bnv_walker`` (earlier, flat)
     - 206,152
     - Finished in 30.7 minutes, 84 % of it in ABC
   * - ``bnv_data_buf`` (earlier, kept ``bnv_buf_banks``)
     - 162,233
     - Finished in 9.9 minutes
   * - ``bnv_host_dma`` (six parts kept, merge entries and unit accounting
       split out of the placement)
     - 27,904 in ``bnv_dma_park``
     - Stopped at the 30-minute limit of ``make synth``
       (``BNV_SYNTH_BLOCKS=bnv_host_dma``) after 24 minutes in ABC on
       ``bnv_dma_park``, the second module mapped, at a load of 20 to 35.
       ``bnv_dma_merge`` took about a minute
   * - ``bnv_host_dma`` (earlier, flat)
     - 124,864
     - Still in ABC at 35 minutes
   * - ``bnv_cmd_table`` (kept ``bnv_cmd_queue``)
     - 112,466
     - Still in ABC after 41.6 minutes, at the 45-minute limit
   * - ``bnv_sq_arb`` (own module, submodules kept)
     - 103,003 (earlier run)
     - The unit finished in 22.6 minutes, with 145,742 cells in its own
       module. With the registered fetch return the whole run finished in 13.5 minutes
   * - ``bnv_be_sched`` (kept ``bnv_sched_ctl``)
     - 99,238
     - Still in ABC after 6 minutes, at the limit, after 28 minutes of
       coarse passes
   * - ``bnv_host_dma`` (kept ``bnv_dma_place``)
     - 51,836
     - Still in ABC after 11 minutes, at the limit
   * - ``bnv_cq_state`` (earlier, kept, in ``bnv_cpl_engine``)
     - 42,234
     - Mapped in about 9 minutes, the coalescing block before it in about 6
   * - ``bnv_alloc_tracker`` (own module, submodules kept)
     - 16,116
     - Reached after 36 minutes of fine passes, still in ABC 3 minutes later
       at the limit

The largest structures of each unit that finished are listed below, with
the cells of each kept submodule and the flops of the largest register
arrays (all lanes, rows or entries together), from ``structures.txt``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Largest structures
   * - ``bnv_cpl_engine``
     - With the CQ state in RAM: ``bnv_cq_state`` 19,058 cells,
       ``bnv_coalesce`` 17,412, ``bnv_cqe_build`` 12,636,
       ``bnv_msix_table`` 6,209, the rest 4,686. SQ heads (``u_sqhead``, a
       RAM below the macro size) 2,064 flops, coalescing stamps 1,419 and
       counts 1,032, the SQ-to-CQ map (``u_map``) 1,032, the output FIFO
       804, five per-CQ flag vectors 645. See `Completion engine`_ for the
       figures before.
   * - ``bnv_sq_arb``
     - Its own module 145,742 cells, ``bnv_sq_pick`` 7,572,
       ``bnv_fetch_ctl`` 6,174, ``bnv_fetch_ret`` 5,938. Per-SQ fetch
       pointer, head and tail (``fetch_ptr_r``, ``head_r``, ``tail_r``)
       4,096 flops each, the queue information RAM (``u_info``, in flops)
       3,096, base address low bits (``u_base_lo``) 2,580, ``busy_r``
       1,664, the two SQE output registers 520 each
   * - ``bnv_exc``
     - ``bnv_exc_errlog`` 10,269 cells (its record array 1,856 flops),
       ``bnv_exc_wdog`` 1,971 cells, the rest 1,259 cells
   * - ``bnv_data_buf``
     - ``bnv_buf_banks`` 94,748 cells (the port steering of 65 banks, and
       1,024 flops of read data), ``bnv_buf_alloc`` 5,406 cells, the rest
       8,753 cells (1,024 flops of fill data)
   * - ``bnv_regs``
     - ``bnv_regs_fw`` 14,242 cells (the mailbox SQ FIFO, 2,048 flops),
       ``bnv_regs_bar0`` 2,893 cells, ``bnv_ctrl_fsm`` 237 cells, the rest
       212 cells
   * - ``bnv_pi_rd``, ``bnv_pi_wr``
     - 11,712 and 11,595 cells, not split. The output FIFO (538 flops),
       the unit context (480) and two beat registers (269 each) of
       ``u_core``
   * - ``bnv_walker`` (earlier tree)
     - Not split (run flat). Eight lanes of flop FIFOs:
       ``u_ext_fifo`` 20,992 flops, ``u_unit_fifo`` 17,024,
       ``u_done_fifo`` 2,688, and the lane state ``o_state`` 2,520

What makes a module slow to map is the same in every case: per-queue,
per-tag or per-lane state held in flops and read through several 128- or
129-way muxes in one cycle, with a write mux of several sources in front of
every flop. The walker keeps 8 lanes of flop FIFOs (38,016 flops in
``u_ext_fifo`` and ``u_unit_fifo``), and the tracker's one module contains
its cache tag and range tables.

Completion engine
~~~~~~~~~~~~~~~~~

The completion engine held 82 bits of state for each of its 129 CQs in
flops (size, tail, head, free count, vector, IEN, enable, phase and the
SQ-to-CQ map), and each field was read by two to four paths in one cycle
(CQE build, reservation, doorbell and configuration read), with a write mux
of up to five sources in front of each flop. Run flat it had 145,727 cells
and did not get through ABC in 30 minutes.

The head and free count of every CQ now sit in ``u_cq_state.u_ptr``, a 129 x
32 RAM (one ``fakeregfile_128x64`` and one row in flops). A reservation
reads it in the cycle it is accepted and a doorbell in a cycle of its own,
and each writes its word back once. Each reader keeps its word current
against the writes that follow its read, and takes a write made in the same
cycle as its read from a register, because the register file returns the
old word then. A CQ that was just enabled reads as head 0 and a free count
of SIZE until its first write, so enabling a CQ needs no RAM write. A
simulation mirror of the old flops checks every word that is used
(``a_db_word``, ``a_db_write_word``, ``a_res_word``).

With its four blocks kept, the engine then mapped in about 20 minutes, to
122,126 cells with +100.5 ps of WC setup slack, and ``bnv_cq_state`` was
still its largest block at 77,265 cells. Its largest flop arrays were the
base address low bits (``u_base_lo``, a RAM below the macro size, 2,580
flops), SIZE and tail (2,064 each), IV and the SQ-to-CQ map (1,032 each).

The tail, phase, SIZE, IV, IEN and base address of every CQ now share one
129 x 94 word in ``u_cq_state.u_cq``. A completion reads it as it moves
into the state stage, and the state stage writes it back with the next
tail and phase as the entry leaves, with the same last-write bypass and
held copy as the pointer RAM, so consecutive CQEs of one CQ still go
through at one a cycle. The doorbell and reservation paths read SIZE and
the tail from ``u_view``, a 129 x 32 copy that takes every write of
``u_cq`` and is read on the pointer RAM's address. The SQ-to-CQ map is in
``u_map``, read together with the SQ head as a completion is taken. A CQ
table write from firmware becomes a read-modify-write of ``u_cq``. Reset
and ``ctrl.clear`` write no RAM, because five per-CQ flag vectors in flops
say which fields still read as their reset value. The simulation mirror of
the old flops checks every word that is used (``a_cur_word``,
``a_map_word``, ``a_db_view`` and ``a_res_view``, beside the pointer
checks).

.. list-table:: ``bnv_cpl_engine`` before and after, ``make synth``
   :header-rows: 1

   * - Module
     - Cells before
     - Cells after
     - Flops after
   * - ``bnv_cq_state``
     - 77,265
     - 19,058
     - 2,599
   * - ``bnv_coalesce``
     - 17,197
     - 17,412
     - 2,919
   * - ``bnv_cqe_build``
     - 12,626
     - 12,636
     - 2,530
   * - ``bnv_msix_table``
     - 6,217
     - 6,209
     - 714
   * - Rest of the engine
     - 4,736
     - 4,686
     - 813
   * - ``bnv_cpl_engine``
     - 122,126
     - 60,001
     - 9,575

The run before did not record the engine's flops. The run before the ready
fix had 16,777, and Yosys counts 16,796 flop bits in the RTL before, 9,625
after and 9,665 with the coalescing RAMs below (``proc``, ``memory`` and
``stat -width`` on the engine with the macros as black boxes, not a make
target). The engine now has six
``fakeregfile_128x64`` instead of four.

These fields stay in flops:

- The SQ heads (``u_sqhead``, 129 x 16) and the map (``u_map``,
  129 x 8) are RAM wrappers below 4,096 bits, so they are flops with one
  read mux each. They are read on one address in one cycle, but they have
  separate writers that cannot wait (the ``sqhead`` port is always ready
  and the configuration bus has no ready), and the wrapper has no write
  mask, so they cannot share one macro word.
- The coalescing counts and timer stamps (1,032 and 1,419 flops in the
  run above). They moved into ``u_count`` and ``u_stamp`` after this run,
  read a cycle ahead by the CQE path and by the timer sweep, but at 1,032
  and 1,419 bits the wrapper keeps them in flops. The engine has not been
  synthesized since, so the cells of ``bnv_coalesce`` with them are not
  known. The pending and fire bits stay in flops, because two vectors'
  pending bits are read in one cycle and the MSI-X block reads every fire
  bit in each cycle.
- The enable bits and the four flag vectors (``attr_set_r``,
  ``tail_set_r``, ``fresh_r``, ``map_set_r``), because reset and clear
  change all 129 at once.

Exception path
~~~~~~~~~~~~~~

The exception path fell from 34,869 cells (an earlier run with operator
sharing) to 13,499, mostly because the
watchdog's 128 x 32 start-time array is now one ``fakeregfile_128x64``
instead of 4,096 flops with their write enables and a 128-way read mux.
Its largest block is now the 16-entry error log (``bnv_exc_errlog``, 10,269
cells for 1,856 flops), whose records are read through a 16-way mux and
then a field mux for the configuration reads. Moving the log into a
``fakeregfile_32x46`` tiling of the RAM wrapper would remove most of it.

Failing paths
-------------

Every failing path found so far belongs to one of the classes below. Hold
and fanout figures are those of the netlist before placement, with ideal
clocks, see `Constraints`_.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Slack
     - Fix
   * - ``bnv_cpl_engine``
     - ``i_func_mask`` (and ``i_msix_enable``) through the MSI-X send
       check, the output FIFO arbitration and the CQE pipeline's ready
       chain to the CQ tail flops (``u_cq_state.tail_r``, since moved into
       ``u_cq_state.u_cq``), the base RAM read and ``o_cpl_ready``, 32
       levels
     - -258.6 setup (346 endpoints)
     - Fixed in the RTL. A CQE now waits on the registered valid of the
       message stage instead of the message's own valid, so the ports no
       longer reach the CQ state. ``CqFullMsixTest``, ``CoalesceTest``, ``CoalesceTimeTest``, ``ReadWriteTest``, ``DoorbellTest``, ``HostWriteErrorTest``, ``ErrorCompletionTest`` and ``HostErrorTest`` pass with it. The engine was later synthesized with its CQ state in RAM (60,001 cells) but not timed.
   * - ``bnv_sq_arb``
     - ``i_fetch_beat_entry`` (522 ps input delay) through five buffers of
       its fanout, the entry lookup and match in ``u_ret`` and back to the
       fetch table's ``next_r``, ``pred_r`` and ``wait_r`` in ``u_track``,
       31 levels
     - -92.4 setup (176 endpoints)
     - Fixed in the RTL. Returned beats and their entry number now pass a
       two-entry FIFO (``u_beat``) before the table lookup, so the path
       starts from a flop, and the fetch return takes one more cycle at
       the same rate. The fetch order, fetch error order, reset, SQ
       wrap, admin mailbox stall, fetch rate, abort race, arbitration,
       read and write, hard reset, SQ deletion and disable tests, and
       ``WrrWeightTest`` on the default and ``no_wrr`` builds pass with
       it, run with COVERAGE=0. Synthesized and timed again
       (``BNV_SYNTH_BLOCKS=bnv_sq_arb make synth``, then
       ``BNV_STA_ONLY=1 make synth``), the arbiter has 103.7 ps of WC setup
       slack and no failing setup endpoint. Its worst path now runs from
       ``i_cqres_rsp_grant`` to the tag credits (``credits_r``), 22 levels.
   * - ``bnv_cpl_engine``, ``bnv_exc``, ``bnv_walker``, ``bnv_sq_arb``
     - A flop or input port wired straight to a macro address or data pin
       (``u_cq_state.u_base_hi``, now ``u_cq_state.u_cq``, ``u_msix_table.u_table``,
       ``u_wdog.u_start_ram``, ``u_block_ram``, the arbiter's
       ``u_base_hi`` from ``i_cfg_wr``), 0 levels
     - -8.6 to -11.9 hold at BC
     - Not an RTL path. The macro views ask for 50 ps of hold, more than a
       flop's clock-to-output at BC (48 ps) less the 10 ps of hold
       uncertainty. The flow's hold repair after clock tree synthesis adds
       the delay, and ``make pnr`` checks the hold slack after it. In the
       layout of the exception path the hold slack after that repair is
       +4.6 ps at BC.
   * - ``bnv_walker``
     - ``g_lane[*].u_lane.u_xfer_fifo.o_count`` to the write address of all
       160 macros of ``u_ctx_ram``, 15 levels, one net with 160 loads
     - -1,531.4 setup (1,120 endpoints)
     - Restructured in the RTL, not yet timed again. The free lanes and the
       lanes that want a write-back are registered, so the RAM address and
       write enable come from flops through an 8-way pick. A lane only
       becomes busy or dirty through the held request, so the registered
       state is still right one cycle later, and no bypass is needed
       because a lane keeps its tag after its write-back.
   * - ``bnv_walker``
     - ``xfer_r`` through the lane decode to every lane's
       ``u_xfer_fifo``, ``u_order_fifo`` and the dispatch registers, 13 to
       23 levels, 164 loads
     - -1,043.5 setup (1,807 endpoints)
     - Restructured in the RTL, not yet timed again. The tag is compared
       with the lane tags as the request is taken and the one-hot match is
       registered, masked by the lanes' valid bits, so the pushes into the
       lane FIFOs start from flops. ``test_walk.py`` and the top-level SGL
       tests pass with both changes.

High-fanout nets are not buffered before placement, so the slack of a path
through one (a RAM address to 160 macros, for example) improves once the
placement repair has built its buffer tree. The logic depth of the two
walker paths (15 and 23 levels) is too much for 1.739 ns even so. A
synthesis of the walker alone after both changes (``BNV_SYNTH_BLOCKS=bnv_walker
BNV_SYNTH_NO_STA=1 make synth``) was stopped by its 30-minute limit in ABC
after mapping two of the eight lanes, at a load average of about 23 on the
eight cores, so the walker has no timing figure after them.

Layout
------

The full design is far past 40,000 cells, so the release layout is run unit
by unit. ``make pnr`` lays out the units listed in ``BNV_PNR_UNITS`` of
``syn/config.mk`` one after another, each from the same configuration and
SDC as synthesis, and ``BNV_TOP=<unit> make pnr`` lays out only that unit.
The units have no size parameters yet, so a unit is laid out at full size or
not at all:

- A unit listed in ``BNV_PNR_OVERSIZE`` is past 40,000 cells in ``make
  synth``. It is not run, and ``make pnr`` names it and fails.
- Every other unit is synthesized by the layout flow first. If its netlist
  has more than 40,000 cells, the run stops there, and ``make pnr`` names
  the unit and fails.
- A unit under the limit runs to the final layout (floorplan at 40 % core
  utilization, placement, clock tree, global and detailed routing, fill and
  RC extraction).

Only one layout runs at a time, on at most four cores (``BNV_PNR_CORES``),
because one detailed route of 35,000 cells needs about 8 GB. Each unit has a
folder ``build/pnr/<unit>/`` with the flow's work area, ``flow.log``,
``time.txt`` (wall time in seconds and peak memory of the largest step in
KiB), and ``load.txt`` and ``memory.txt`` (``uptime`` and ``free -m`` once
a minute).

After the flow, ``syn/pnr_check.tcl`` reads the final database with the
extracted parasitics into OpenROAD and writes ``check.txt``, and
``syn/pnr_report.py`` reads every unit's reports and writes
``build/pnr/summary.txt``. The target fails on any of the following:

.. list-table::
   :header-rows: 1

   * - Check
     - Source
     - Passes when
   * - Every net routed
     - Signal nets of two or more pins without a wire, counted in the final
       database
     - 0
   * - Detailed-route DRC
     - The last violation count in ``5_2_route.log``, which must match the
       violations listed in ``5_route_drc.rpt``
     - 0
   * - Setup, WC and BC
     - Worst and total negative slack with the extracted parasitics and
       propagated clocks
     - WNS not negative
   * - Hold, WC and BC
     - Worst and total negative slack, as for setup
     - WNS not negative
   * - Area and utilization
     - Standard cells without fill, macros, and their sum over the core
       area
     - reported only
   * - Reports
     - ``status``, ``check.txt``, the route log and report, ``time.txt``,
       ``load.txt``
     - every file present and every line parsed

Unlike the timing in ``make synth``, the layout timing has no exception at
all. The reset input is timed like any other input, because the floorplan
repair has buffered its net by then.

Layout results
~~~~~~~~~~~~~~

The layouts below were run with ``BNV_TOP=<unit> make pnr``, one at a
time, in a clone of this tree. The same eight-core machine ran synthesis
and simulations beside them, so the run times are not run-time figures.
The load column gives the one-minute load average sampled once a minute
during each run. Slacks are in ps, with the extracted parasitics of the
final layout.

The register file and both sides of the protection engine were laid out
on two cores with the port delays taken from a flop's clock pin (see
`Constraints`_), beside a synthesis of other units. All three passed every
check. The exception path was laid out
on four cores with the earlier constraints, which took the port delays
from the ``clk`` port, and has not been laid out again since, so its
figures are those of the earlier constraints.

.. list-table::
   :header-rows: 1

   * - Unit
     - Routed nets, DRC
     - Setup WNS / TNS, WC
     - Setup WNS / TNS, BC
     - Hold WNS, WC / BC
     - Cell / macro area (um\ :sup:`2`), utilization
     - Run time, peak memory
     - Load
   * - ``bnv_pi_rd``
     - 12,180 of 12,180, 0
     - +331.3 / 0
     - +528.8 / 0
     - +43.0 / +31.0
     - 1,806 / 0, 42.2 %
     - 38 min, 4.4 GiB
     - 3.0 to 13.6 (mean 7.5)
   * - ``bnv_regs``
     - 18,545 of 18,545, 0
     - +254.5 / 0
     - +483.2 / 0
     - +50.0 / +26.4
     - 2,577 / 0, 42.6 %
     - 47 min, 6.0 GiB
     - 4.9 to 12.2 (mean 7.1)
   * - ``bnv_exc`` (earlier constraints)
     - 14,852 of 14,852, 0
     - +481.0 / 0
     - +581.0 / 0
     - +53.9 / +4.6
     - 2,009 / 281, 43.3 %
     - 121 min, 5.5 GiB
     - 11 to 36 (mean 23)
   * - ``bnv_pi_wr``
     - 12,100 of 12,100, 0
     - +372.9 / 0
     - +539.2 / 0
     - +43.4 / +32.4
     - 1,794 / 0, 42.3 %
     - 35 min, 4.4 GiB
     - 3.1 to 18.9 (mean 9.5)

``BNV_TOP=bnv_exc make pnr`` was started again with the current
constraints on two cores and stopped in the detailed route, so the
exception path has no final figures with them. Its clock-tree step found
hold violations at 37 endpoints only, all on write data pins of the
watchdog's start-time macro (``u_wdog.u_start_ram``, worst -12.1 ps), and
repaired them with 37 buffers (+0.1 % area). With the earlier constraints
the same step had found 1,973 failing endpoints and added 1,452 buffers.
Setup WNS at WC was +412.8 ps after the clock tree and +389.0 ps with the
global-route parasitics.

Cell area counts every standard cell except fill, so it includes the tap
cells, the clock buffers and the buffers added by repair (12,634 cells in
``bnv_pi_rd``, 12,553 in ``bnv_pi_wr``, 18,880 in ``bnv_regs`` and 15,484
in ``bnv_exc``).

With the port delays taken from the clock pin of a flop, the hold repair
after clock-tree synthesis found no hold violation in any of the three
units and added no buffer, and no setup violation either (setup WNS +330.8 ps in
``bnv_pi_rd`` after the clock tree). The clock trees have 125 buffers for
2,185 sinks in ``bnv_pi_rd``, 124 for 2,187 in ``bnv_pi_wr`` and 199 for
3,412 in ``bnv_regs``, four buffers deep. An input registered without logic now keeps its minimum
delay as hold margin: in ``bnv_pi_rd`` after the clock tree, ``i_beat[229]``
into ``u_core.beat0_r[229]`` has +20.9 ps of hold slack at BC, with the
reference flop's clock at 120.9 ps and the capturing flop's at 154.2 ps.
In the final layouts the worst hold path at BC is internal in
``bnv_pi_rd`` (``u_core.meta_idx_r`` to ``u_core.info0_r``) and an output
register in ``bnv_regs`` (``u_bar0`` to ``o_bar_rdata[19]``). The detailed
router needed five passes in ``bnv_pi_rd`` (2,886, 263, 152, 1 and 0
violations), four in ``bnv_pi_wr`` (3,015, 248, 153 and 0) and seven in
``bnv_regs`` (3,780, 353, 143, 7, 3, 3 and 0).

Before the change, ``BNV_TOP=bnv_pi_rd make pnr`` and ``BNV_TOP=bnv_pi_wr
make pnr`` stopped in the hold repair after clock-tree synthesis
(``RSZ-0060``, maximum buffer count reached). Before repair, 805 and 801
endpoints failed hold at BC, worst -163.9 and -162.8 ps, on the input beat
register ``u_core.beat0_r`` (loaded straight from ``i_beat``) and the unit
context ``u_core.unit_r``, and 2,530 and 2,513 hold buffers later the worst
hold slack was still -64.5 and -60.8 ps. ``BNV_TOP=bnv_regs make pnr``
stopped in the same step with 2,733 failing endpoints after 3,801 hold
buffers. The minimum input delay (50 ps) was taken from the ideal clock at
the port, while the capturing flops saw the clock tree's insertion delay,
so every input registered without logic needed that delay in buffers.

The exception path's flow step figures, with the earlier constraints, were
these:

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall time, peak memory
   * - Synthesis
     - 13,499 cells, 1 ``fakeregfile_128x64``
     - 1.0 min
   * - Floorplan and placement
     - 2,104 um\ :sup:`2` of cells and macro on a core at 40 % utilization
       (41.7 % in global placement)
     - 7.0 min, 0.64 GB
   * - Clock tree and repair
     - Setup WNS +477.6 ps at WC after repair, no setup violation. Hold
       failed at 1,973 endpoints before repair (worst -179.0 ps) and was
       repaired with 1,452 buffers (+4.8 % area, worst +0.1 ps)
     - 1.6 min, 0.45 GB
   * - Global route
     - Setup slack +471.5 ps at WC with global-route parasitics
     - 14.9 min, 0.69 GB
   * - Detailed route
     - 2,741 violations after the first pass (mostly M2 end-of-line keep-out
       and spacing), 209 after the second, 83 after the third and 0 after
       the fourth
     - 92.3 min, 5.6 GB
   * - Fill, extraction and final report
     - Final report with the extracted parasitics
     - 1.2 min, 0.75 GB

Not laid out
~~~~~~~~~~~~

These units are not laid out. Each one makes ``make pnr`` fail, by name,
until it has size parameters or, for the last four, a finished synthesis.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells in ``make synth``
     - Reason
   * - ``bnv_walker``
     - 333,865
     - Past 40,000 cells, excluded in ``syn/config.mk``
   * - ``bnv_sq_arb``
     - 165,426
     - Past 40,000 cells, excluded in ``syn/config.mk``
   * - ``bnv_cpl_engine``
     - 60,001 (122,126 before its CQ state moved into RAM)
     - Past 40,000 cells, excluded in ``syn/config.mk``
   * - ``bnv_data_buf``
     - 108,907
     - Past 40,000 cells, excluded in ``syn/config.mk``
   * - ``bnv_cmd_table``, ``bnv_be_sched``, ``bnv_host_dma``,
       ``bnv_alloc_tracker``
     - not known
     - Synthesis does not finish in 45 minutes (see the synthesis results), so the
       layout flow would not get past its first step. Excluded in
       ``syn/config.mk``.

Gate-level check
----------------

``make gls`` simulates the synthesized netlist of the whole design in Icarus
Verilog. It reads the netlists that ``make synth`` leaves in
``build/syn/<block>/results/asap7/<block>/base/1_2_yosys.v``, that of
``bnv_top`` and one for each unit below it, with the instance parameters
removed as for OpenSTA. The cells are simulated with the platform's models
(``verilog/stdcell/*RVT*.v`` and ``empty.v`` under ``FLOW_HOME``) and the
macros with the models in ``syn/models/``. Icarus has no random
initialization, so every flop and macro word starts unknown.

The testbench is the one of the top-level tests. Icarus cannot read
``bnv_pkg``, so ``syn/gls.py`` first has Yosys elaborate ``bnv_tb_top``
into plain Verilog with ``bnv_top`` as a black box. The clock gate's enable
is left undriven in that copy, because Yosys would turn its initial value
into a constant, and the test sets it as it does in Verilator. An input
that no partner model drives at time zero is tied to 0. The tests are in
``dv/tests/cocotb_gls.py`` and use the top-level environment unchanged,
with shorter partner latencies (host 40, DRAM 20 and back end 100 cycles)
because the check is of function and the simulation is slow.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``ResetKnownTest``
     - After 16 reset cycles, each of the 31 control outputs of
       ``bnv_top`` (every output whose name ends in ``valid``, ``ready``,
       ``resp`` or ``irq``) is 0 or 1 at every falling clock edge for 64
       cycles
   * - ``IdleReadWriteTest``
     - The same check on every cycle of the test, the controller enabled
       with one I/O queue pair, and an idle 4 KiB write (eight 512-byte
       blocks) and a read of the same blocks, whose completions and data
       the scoreboard checks against the model

The target fails when a netlist is missing (it names the blocks), when a
control output is unknown (it names the outputs and the cycle), when a
test fails, or when a test runs past ``BNV_GLS_MINUTES`` (60) minutes of
wall time, which it reports with the simulation speed.
``BNV_GLS_TOP=<unit> make gls`` instead runs ``UnitResetTest`` on the
netlist of one unit alone, with every input at 0, and checks the same kind
of outputs of its ports for 64 cycles after reset. ``BNV_GLS_RTL=1 make
gls`` runs the two top-level tests on the Verilator build of the RTL
instead, to check the tests themselves.

Gate-level results
~~~~~~~~~~~~~~~~~~

The units below were run with ``BNV_GLS_TOP=<unit> make gls`` on their
netlists from ``make synth``, one at a time, on a shared eight-core machine
with a load of about 7. Every unit but the DMA engine leaves reset with its
control outputs known. The second column counts the outputs that were unknown before the
first clock edge, which shows that the check starts from unknown state.
Speed is that of the 64 idle cycles after reset. The check also fails when
it should: with the ``o_irq`` flop of ``bnv_exc`` wired to hold its own
value, ``UnitResetTest`` reports ``o_irq`` unknown in the first cycle after
reset.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, flops
     - Control outputs, unknown before the first edge
     - Result
     - Idle cycles a second
   * - ``bnv_exc``
     - 13,499, 2,315
     - 4, 2
     - passed
     - 661
   * - ``bnv_regs``
     - 17,482, 3,250
     - 22, 3
     - passed
     - 467
   * - ``bnv_pi_rd``
     - 11,712, 2,093
     - 4, 2
     - passed
     - 651
   * - ``bnv_pi_wr``
     - 11,595, 2,093
     - 4, 2
     - passed
     - 764
   * - ``bnv_cpl_engine``
     - 60,215, 9,623
     - 10, 4
     - passed
     - 57
   * - ``bnv_data_buf``
     - 108,907, 3,143
     - 11, 0
     - passed
     - 662
   * - ``bnv_sq_arb``
     - 167,351, 25,124
     - 9, 6
     - passed
     - 20
   * - ``bnv_walker``
     - 363,587, 60,781
     - 6, 3
     - passed
     - 11
   * - ``bnv_cmd_table``
     - 73,226, 8,435
     - 9, 7
     - passed
     - 76
   * - ``bnv_be_sched``
     - 165,088, 21,064
     - 26, 14
     - passed
     - 13
   * - ``bnv_host_dma``
     - 175,891, 27,753
     - 15, 9
     - failed, ``o_host_wvalid`` and ``o_sent_valid`` unknown from the
       first and second cycles after reset
     - 13
   * - ``bnv_alloc_tracker``
     - 612,142, 57,894
     - 15, 11
     - passed
     - 3.8

The netlists of the command table, scheduler, DMA engine and tracker were
synthesized by ``make synth`` from newer RTL of those units than this
tree's. The DMA engine's failure is the pessimism of unknown values in gate
simulation rather than a fault of the logic. In ``u_wr``, the count of the
two-entry W beat FIFO ``u_wbeat`` is reset to 0, but in the first cycle
after reset its next value comes out unknown: the netlist computes the pop
from the head entry's ``nobeat`` and ``evt`` fields (FIFO storage, never
reset) in gates where the zero count is not a controlling input, although
the pop is 0 for every value of them. The count then makes ``o_host_wvalid``
unknown, and through the pop into the sent-event FIFO ``u_sent`` also
``o_sent_valid`` a cycle later. The DMA netlist of a later merged tree
fails the same way. Resetting those two fields of the FIFO storage, or
gating the FIFO's output data with its valid, would keep the unknown value
out of the count.

``make gls`` of the whole design, with these netlists and that of the top
(1,781,011 cells and 223,568 flops in all), compiled in Icarus in 409 s
with a peak of 17.3 GB in the compiler. Both tests failed in the first
cycle after reset on ``host_axi_wvalid``, the DMA engine's ``o_host_wvalid``
above, and the host memory model then stopped on the unknown value. The
other 30 control outputs were known at that point. Clocked idle with every
input at 0, outside the tests, the same build ran 2.4 cycles a second in
6.3 GB, so ``IdleReadWriteTest`` (1,655 cycles on the RTL) would take about
12 minutes of simulation once the reset check passes. With
``BNV_GLS_RTL=1 make gls`` both tests pass on the RTL, and
``IdleReadWriteTest`` takes 1,655 cycles.
