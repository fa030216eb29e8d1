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
and collisions into seventeen wrapper shapes (single tile, many tiles, spare
rows in flops, spare tile, flops only, the smallest macro array, one shallow
two-port tile, two small two-port arrays forced onto a macro, and one or two
shallow single-port tiles) and compares every read with a reference array.

``bnv_ram_1r1w`` takes ``MACRO``, which puts an array of fewer than 4,096
bits and its last partial tile on macros too. The command table and the
scheduler set it on every RAM that is a macro at full size, so that their
builds at the layout sizes keep the same macros (each of them one macro
column, with rows left unused). Without it the scheduler would turn about
13,500 bits into flops at the layout sizes.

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
       of them side by side would be half empty and three times the area
       (6,774 um\ :sup:`2` against 2,248). The depth follows from the
       1,023 bursts that may await their B response. The netlist of
       ``make synth`` has the eight macros.
   * - Park entries, 256 x 112 (``u_host_dma.u_park.u_store``)
     - Four ``fakeregfile_128x64``, 88 % of their bits used
     - Read by the drain and written by the commit in one cycle. In flops
       the 28,672 bits would cost a write enable per bit and a 256-way
       read mux.
   * - Merge entry data, 16 x 256 (``u_host_dma.u_place.u_merge.u_data_ram``)
     - Four ``fakeregfile_64x64``, a quarter of their rows used
     - An entry is read and written whole in one cycle, and 64 rows is the
       smallest two-port macro. The four macros take 917 um\ :sup:`2`,
       less than the 4,096 flops with their write enables and 16-way read
       mux that they replace.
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
buffer, completion engine, exception path, DMA engine and command table (236
``fakeregfile_128x64`` and one ``fakeregfile_64x64``) were confirmed in
their netlists from ``make synth``.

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
   * - ``u_walker.g_ctx_bank[0..7].u_ram`` (8 banks)
     - 1r1w
     - 512 x 318
     - 20 ``fakeregfile_128x64`` each, 160 in all
   * - ``u_walker.g_lane[0..7].u_lane.u_resolve.u_desc.u_frame_ram`` (8
       lanes)
     - 1r1w
     - 64 x 256
     - 4 ``fakeregfile_64x64`` each
   * - ``u_cmd_table.u_queue.u_ram``
     - 1r1w
     - 4096 x 175, before the per-command storage change 4096 x 504
     - 96 ``fakeregfile_128x64``, before 256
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
     - 1024 x 288
     - 40 ``fakeregfile_128x64``
   * - ``u_cmd_table.u_key_table.u_insert_flags``,
       ``u_release_flags``, ``u_release_copy``
     - 1r1w
     - 128 x 64 each
     - 1 ``fakeregfile_128x64`` each
   * - ``u_cmd_table.u_queue.u_pop_flags``
     - 1r1w
     - 128 x 64
     - 1 ``fakeregfile_128x64``
   * - ``u_cmd_table.u_queue.u_push_flags``
     - 1r1w
     - 64 x 64
     - 1 ``fakeregfile_64x64``
   * - ``u_host_dma.u_rd.u_land.u_ram``
     - 1r1w
     - 512 x 268
     - 20 ``fakeregfile_128x64``
   * - ``u_host_dma.u_rd.u_fetch_buf.u_ram``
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
     - 8 ``fakeregfile_128x64``
   * - ``u_host_dma.u_park.u_store``
     - 1r1w
     - 256 x 112
     - 4 ``fakeregfile_128x64``
   * - ``u_host_dma.u_place.u_merge.u_data_ram``
     - 1r1w
     - 16 x 256
     - 4 ``fakeregfile_64x64``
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
     - 128 x 182
     - 3 ``fakeregfile_128x64``
   * - ``u_be_sched.u_ctl.u_count.u_end_fifo.u_ram``
     - 1r1w
     - 256 x 33
     - 2 ``fakeregfile_128x64``
   * - ``u_be_sched.u_ctl.u_count.u_info_ram``
     - 1r1w
     - 256 x 24
     - 2 ``fakeregfile_128x64``
   * - ``u_be_sched.u_ctl.u_count.u_end_ram``
     - 1r1w
     - 256 x 22
     - 2 ``fakeregfile_128x64``
   * - ``u_be_sched.u_ctl.u_count.u_fin_ram``
     - 1r1w
     - 256 x 22
     - 2 ``fakeregfile_128x64``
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
   * - ``u_host_dma.u_park.u_next``
     - 1r1w
     - 256 x 8
     - flops
   * - ``u_host_dma.u_park.u_head``, ``u_host_dma.u_park.u_tail``
     - 1r1w
     - 128 x 8
     - flops
   * - ``u_host_dma.u_rd.u_tag_info``
     - 1r1w
     - 128 x 11
     - flops
   * - ``u_host_dma.u_rd.u_tag_beat``
     - 1r1w
     - 128 x 4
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

Every row is of this tree. The whole design was synthesized and timed by
one run of ``BNV_SYNTH_JOBS=2 BNV_SYNTH_CORES=1 make synth``, beside one
layout of two threads. Later commits of the tree add only assertions and
comments to the RTL, which synthesis does not read.

The scheduler's row moved from +101.7 ps on the tree before, whose
splitter offered a last unit without checking its end record's room, to
+15.5 ps. The worst path of the new netlist runs from the look-ahead's
ring RAM through the splitter's ring-head cancel check and the look-ahead's
bind to the response stage (``u_rsp.w_data_r``, 31 levels). That path
does not pass the changed offer logic. OpenSTA on the two netlists gives
the splitter's ``o_head_cancel`` at 839.1 ps before and 843.0 ps now, and
the path's end at 1,461.5 ps before and 1,674.5 ps now, so the loss is in
the look-ahead and the response stage, which now have more buffer levels.
Their RTL did not change, but their netlists differ between the two runs
(for example 36,775 against 37,626 cells for the slot status), while a
second run of this tree gave a netlist identical to the first. Why an edit
of the splitter changes the mapping of other modules was not found. Paths
from the ring RAM to the response stage had at worst +126.0 ps before.

Load is the one-minute load average of the eight-core machine, sampled with
``uptime`` once a minute during each run. It stayed at or below 8 in every
run in the table. Setup slack is at WC, hold
slack at BC and WC, and all slacks are in ps. TNS is the total negative
setup slack at WC. Cells, flops and area are those of the unit alone,
without the units below it, and the flops do not include macros. Peak
memory is that of the largest process of the run. The row of ``bnv_top``
gives the cells of its glue alone (its own netlist with every unit as a
black box) and the slacks of the linked top, see `Top level`_.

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
   * - ``bnv_cpl_engine``
     - 60,523
     - 9,882
     - 9,881
     - 6 ``fakeregfile_128x64``
     - +231.4 / 0
     - -8.6 / +41.7
     - 1.6 min, 0.2 GiB
     - 0.6 to 2.8 (mean 1.9)
   * - ``bnv_cmd_table``
     - 73,024
     - 8,851
     - 74,391
     - 236 ``fakeregfile_128x64``, 1 ``fakeregfile_64x64``
     - +74.1 / 0
     - -11.9 / +37.9
     - 1.7 min, 0.3 GiB
     - 0.6 to 2.9 (mean 1.9)
   * - ``bnv_sq_arb``
     - 167,507
     - 25,124
     - 22,493
     - 1 ``fakeregfile_128x64``
     - +152.1 / 0
     - -10.0 / -10.0
     - 4.3 min, 0.6 GiB
     - 2.8 to 4.1 (mean 3.6)
   * - ``bnv_data_buf``
     - 108,772
     - 3,143
     - 191,042
     - 65 ``fakeram7_256x256``
     - +227.7 / 0
     - +13.6 / +22.6
     - 3.0 min, 0.5 GiB
     - 2.9 to 3.8 (mean 3.5)
   * - ``bnv_exc``
     - 13,499
     - 2,315
     - 2,122
     - 1 ``fakeregfile_128x64``
     - +730.3 / 0
     - -11.9 / -10.0
     - 0.3 min, 0.2 GiB
     - 3.8 to 3.8 (mean 3.8)
   * - ``bnv_regs``
     - 17,482
     - 3,250
     - 2,432
     - none
     - +538.4 / 0
     - +13.2 / +48.2
     - 0.4 min, 0.2 GiB
     - 3.8 to 4.0 (mean 3.9)
   * - ``bnv_pi_rd``
     - 11,692
     - 2,093
     - 1,711
     - none
     - +575.2 / 0
     - +25.4 / +51.6
     - 0.4 min, 0.2 GiB
     - 4.0 to 4.1 (mean 4.0)
   * - ``bnv_pi_wr``
     - 11,453
     - 2,093
     - 1,685
     - none
     - +531.2 / 0
     - +25.5 / +51.6
     - 0.3 min, 0.2 GiB
     - 4.1 to 4.3 (mean 4.2)
   * - ``bnv_walker``
     - 378,757
     - 61,612
     - 101,916
     - 160 ``fakeregfile_128x64``, 32 ``fakeregfile_64x64``
     - +110.0 / 0
     - -10.0 / -10.0
     - 7.1 min, 0.8 GiB
     - 4.0 to 4.8 (mean 4.2)
   * - ``bnv_host_dma``
     - 176,194
     - 27,853
     - 41,504
     - 62 ``fakeregfile_128x64``, 4 ``fakeregfile_64x64``
     - +77.9 / 0
     - -12.0 / +22.6
     - 4.0 min, 0.5 GiB
     - 4.0 to 4.3 (mean 4.1)
   * - ``bnv_be_sched``
     - 191,503
     - 25,506
     - 30,626
     - 20 ``fakeregfile_128x64``
     - +15.5 / 0
     - -11.9 / -10.0
     - 5.4 min, 0.7 GiB
     - 4.0 to 4.7 (mean 4.3)
   * - ``bnv_alloc_tracker``
     - 630,252
     - 60,121
     - 84,789
     - 6 ``fakeregfile_64x64``, 4 ``fakeram7_64x256``
     - +226.6 / 0
     - -11.6 / +38.4
     - 6.6 min, 1.2 GiB
     - 3.0 to 4.6 (mean 3.7)
   * - ``bnv_top``
     - 317
     - 0
     - 30
     - none
     - +14.7 / 0
     - -12.0 / +22.6
     - 0.2 min, 0.2 GiB
     - 4.2 to 4.3 (mean 4.3)

Top level
~~~~~~~~~

The top is linked from its own netlist and the netlists of all eleven units
(the protection engine's two sides inside the scheduler), and timed by the
STA step of ``make synth`` with the top's port constraints, so the paths
between units are timed as well as those inside them. OpenSTA needed 3.6
minutes and 8.2 GB for the linked design.

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup WNS
     - Setup TNS
     - Hold WNS
   * - WC
     - +14.7
     - 0
     - +22.6
   * - BC
     - +396.9
     - 0
     - -12.0

No path fails setup at WC. The worst is inside the scheduler, from the
look-ahead's ring RAM through the splitter's ring-head cancel check and the
look-ahead's bind to the response stage (``u_rsp.w_data_r``, 31 levels,
+14.7 ps). The worst path between units is the host read address handshake
into the DMA engine's placement context (``i_host_arready`` to
``u_place.cur_addr_r``, 22 levels, +77.9 ps), whose budget is the port
delays of the SDC. Hold fails at
BC only where a flop drives a macro pin with no gate between (0 levels,
-2.5 to -12.0 ps), the class described in `Failing paths`_, including two
such pins between units (``u_regs`` to the SQ arbiter's ``u_base_hi`` and
``u_cmd_table`` to the scheduler's ``u_dsm_ram``).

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
   * - ``bnv_host_dma`` (six parts kept, park lists and read tag fields in
       RAM)
     - 54,220 cells in ``bnv_dma_park`` after mapping, the largest kept part
     - The whole run finished in 6.8 minutes on one core, with every part
       mapped in under two minutes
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
   * - ``bnv_cmd_table`` (flags in RAM, tag pool and namespace table
       kept)
     - 55,720 cells in its own module after mapping
     - The whole run finished in 2.8 minutes, 117 s of it in ABC
   * - ``bnv_sq_arb`` (own module, submodules kept)
     - 103,003 (earlier run)
     - The unit finished in 22.6 minutes, with 145,742 cells in its own
       module. With the registered fetch return the whole run finished in 13.5 minutes
   * - ``bnv_be_sched`` (earlier, kept ``bnv_sched_ctl``, contexts in flops)
     - 99,238
     - Still in ABC after 6 minutes, at the limit, after 28 minutes of
       coarse passes
   * - ``bnv_be_sched`` (contexts in RAM, nine parts kept)
     - 36,806 cells in ``bnv_sched_slot_status``, the largest part
     - The unit finished in 7.1 minutes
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
   * - ``bnv_alloc_tracker`` (table in 16 groups, cache written per line)
     - 87,933 in ``bnv_trk_cache``, 59,826 in ``bnv_trk_lines``, 20,388 in
       the one shared ``bnv_trk_group``
     - Finished in 15.8 minutes, see `Allocation tracker`_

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
   * - ``bnv_host_dma``
     - ``bnv_dma_park`` 54,220 cells, ``bnv_dma_rd`` 37,756, ``bnv_dma_wr``
       36,637, ``bnv_dma_place`` 19,425 with ``bnv_dma_units`` 17,880 and
       ``bnv_dma_merge`` 10,008 below it, the rest 18. The park's next
       pointers (``u_next``) and entry recycle FIFO 2,048 flops each, its
       head and tail pointers 1,024 each, its ready and cancel queues 896
       each, the write side's slot data FIFO 2,048, the placement's unit
       tags 1,536 and read counts 1,024, the read side's tag fields
       (``u_tag_info``) 1,408
   * - ``bnv_be_sched``
     - ``bnv_sched_rsp`` 46,741 cells of its own (128 slots of wait flags,
       slot fields and three 128-way picks), ``bnv_sched_slot_status``
       36,806 (the first error of each slot, one write port per status
       source), ``bnv_sched_ctl`` 30,314 (context flags, per-SQ epochs and
       statuses, the splitter), ``bnv_sched_cam`` 15,604, the lookahead
       10,048, the read path 9,828, ``bnv_sched_count`` 8,245, the write
       path 6,267, the tracker port 547. Context tags in the Abort match
       (``u_cam.tag_r``) 3,072 flops, per-SQ deletion statuses 1,677, slot
       statuses 1,664, slot tags (``u_tag_ram``, below the macro size)
       1,536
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
   * - ``bnv_cmd_table``
     - Its own module 55,720 cells (queue, validator, key table,
       completion stage and Abort together), ``bnv_ns_table`` 17,652,
       ``bnv_tag_pool`` 975. Namespace sizes and bases (``nsze_r``,
       ``base_r``) 1,280 and 1,152 flops, the prefetch buffer 700, the
       validator output 498, the entry and key stage SQE registers 410 each.
       See `Command table`_ for the split by block before the control paths
       were registered.
   * - ``bnv_pi_rd``, ``bnv_pi_wr``
     - 11,712 and 11,595 cells, not split. The output FIFO (538 flops),
       the unit context (480) and two beat registers (269 each) of
       ``u_core``
   * - ``bnv_walker``
     - Eight lanes (``bnv_walk_lane``) of 42,581 to 43,025 cells each,
       the segmenter 3,027 and the rest 33,969 (write stage, bank read
       select and bypass of the walk state RAM, dispatch and list read
       issue). The lanes' flop FIFOs: ``u_ext_fifo`` 21,504 flops,
       ``u_unit_fifo`` 17,344, ``u_done_fifo`` 2,752, and the lane state
       ``o_state`` 2,544. The write stage and the bypass copy hold 318 flops
       each

What makes a module slow to map is the same in every case: per-queue,
per-tag or per-lane state held in flops and read through several 128- or
129-way muxes in one cycle, with a write mux of several sources in front of
every flop. The walker keeps 8 lanes of flop FIFOs (38,016 flops in
``u_ext_fifo`` and ``u_unit_fifo``), and the tracker's one module contains
its cache tag and range tables.

Command table
~~~~~~~~~~~~~

The command table never finished synthesis while the dispatch queue kept
its queued flags and Abort marks and the key table kept its valid bits in
flops. Each was read through a 4,096-way or 1,024-way mux in the same cycle
in which its result decided the writes to the same flops. ``bnv_cmd_queue``
handed ABC 83,228 gates and did not map in 69 minutes, and
``bnv_key_table`` synthesized alone with the same flow (a size probe, not a
make target) was still in ABC when its 30-minute limit stopped it.

.. list-table:: Per-tag and per-way flags of ``bnv_cmd_table``
   :header-rows: 1

   * - Flags
     - Before
     - Now
   * - Dispatch queue, queued and Abort mark per tag
     - ``queued_r``, ``aborted_r``, 8,192 flops
     - P (``u_push_flags``, 64 x 64) and O with the mark M
       (``u_pop_flags``, 128 x 64), 12,288 RAM bits in one
       ``fakeregfile_64x64`` and one ``fakeregfile_128x64``
   * - Key table, valid per way
     - eight 1,024-bit vectors, 8,192 flops
     - insert flags and release flags (with a copy for the set reads),
       three 128 x 64 RAMs, 24,576 RAM bits in three
       ``fakeregfile_128x64``
   * - Rows written since reset or clear
     - none
     - 448 flops (``push_fresh_r``, ``pop_fresh_r``, ``insert_fresh_r``,
       ``release_fresh_r``)

Each flag is changed by a read-modify-write with a one-deep bypass, and
each RAM has one writing stream, so the rates of the queue and the key
table are unchanged. ``doc/interface/cmd.rst`` describes both. The first
run after the change, with seven submodules kept, mapped in 2.5 minutes:

.. list-table:: ``bnv_cmd_table`` by kept block, flags in RAM, first run
   :header-rows: 1

   * - Block
     - Cells
   * - ``bnv_cmd_queue``
     - 19,587
   * - ``bnv_ns_table``
     - 17,708
   * - ``bnv_validator``
     - 11,476
   * - ``bnv_key_table``
     - 9,552
   * - ``bnv_cmd_cpl``
     - 4,546
   * - ``bnv_tag_pool``
     - 998
   * - ``bnv_cmd_abort``
     - 639
   * - Rest of the table
     - 2,022
   * - ``bnv_cmd_table``
     - 66,528

That run failed setup at WC by up to 2.9 ns (see `Failing paths`_). ABC
buffers no net that crosses a kept boundary, and no net into a macro pin,
so the failing paths were combinational chains that ended in such fanouts.
The fixes registered those paths and keep only the tag pool and the
namespace table as separate blocks, so that ABC sees the control nets of the
queue, validator, key table, completion stage and Abort in one module and
buffers them. They added 7,819 cells (the entry stage, the key RAM's write
registers, a second namespace entry mux and the buffers) and cost two cycles of latency
per command (the entry stage and the registered command end) and one cycle
for a command ended in the queue or an Abort's cancel. The namespace table
keeps its 32 entries in flops, because ``o_ns_info`` presents every entry.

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

Host DMA engine
~~~~~~~~~~~~~~~

With its six parts kept and its state in flops, the DMA engine stopped at
the 30-minute limit after 24 minutes in ABC on ``bnv_dma_park`` (27,904
gates). The park held the head and tail of every slot's list (128 x 8
each) and 256 next pointers in flops, and in one cycle it read the next
pointer of the head of the draining slot, linked an appended segment
behind the tail of another slot and decided both from the slot flags, so
every pointer sat behind cascaded 128- and 256-way muxes with 192 write
ports. The read side wrote the kind, base and beat count of a tag
(``tag_base_r`` 128 x 9 with 193 write ports) at the tag picked by a
128-way priority encoder.

The park's pointers are now ``bnv_ram_1r1w`` instances with one read and
one write a cycle (``u_head``, ``u_tail``, ``u_next``), a segment is
registered in a two-entry input queue with its entry before it reaches any
slot mux, and the read side reads a tag's fields from two RAMs addressed by
the R channel ID (``u_tag_info``, ``u_tag_beat``). The microarchitecture
describes the pipeline and its bypasses. All five RAMs are below 4,096 bits,
so the wrapper keeps them in flops, but each has a single write decoder
and a single read mux. The engine then mapped in 6.8 minutes.

The first timed netlist of this tree failed setup at WC, and the failing
paths were fixed in the RTL in three rounds (see `Failing paths`_). The
placement, the fetch and list clients and the placement segment queue now
offer their next read and their queue head from registers, the unit
accounting takes an accepted segment a cycle later, and the read side reads
its first-beat flag with the tag RAMs. ``test_dma.py`` and the top-level
tests of the DMA engine keep their figures, except that the idle 4 KiB
read takes one more cycle in the controller (133 instead of 132) and the
99.9th percentile of ``LoadedReadTest`` rises from 415 to 416 cycles.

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

Allocation tracker
~~~~~~~~~~~~~~~~~~

A run of the flow's Yosys script by hand on the tracker alone (one core, a
load of 3 to 5, not a make target) found why the unit did not finish. After
the fine passes ``bnv_trk_pipe`` held 619,287 cells and ``bnv_trk_cache``
150,824. Every write at a variable index into a packed per-entry vector
(``start_r[free_idx] <= ...`` in the pending table, ``tag_line_r[victim]``,
``tail_r[line]`` and ``top_r[line]`` in the cache) became a bitwise mux and
a mux over the whole vector, about 200,000 mux bits in the table and
120,000 in the cache. Compare 1 of the table added 512 full subtractors of
37 and 38 bits. ABC on the cache alone ran past five minutes.

The entries of the pending table stay in flops, because every entry is
compared with the operation in every cycle, but they now sit in 16 groups
of 16 (``bnv_trk_group``), each with its own compare, classification,
lowest free entry, largest-end search and entry writes. An insert never
meets a mark or step commit, so the table writes through one bus with a
decoded enable per entry. Compare 1 places each edge by equality against
the unit's 16-block step and the next, which gives the same offsets
(``a_offsets`` compares them with a subtraction in every cycle). The cache
writes its tags, dirty and fill flags, park tails, level 3 lines, park
entries and miss identifiers with one decoded enable per line or entry, and
each line takes its tag from the one level that owns its set, so the level
of a line is no longer stored. The cache's compare and decide stages
(``bnv_trk_decide``), tags (``bnv_trk_tags``) and fills (``bnv_trk_fill``)
are kept as modules of their own as well. The 16 groups are alike, so
``syn/keep.tcl`` points their instances at one module (``BNV_SHARE`` in
``syn/config.mk``), which ABC maps once. It checks that the copies are the
same RTL, with the front end's numbered names renumbered, before it does.

.. list-table:: ``bnv_alloc_tracker`` before and after, gates into ABC
   :header-rows: 1

   * - Module
     - Before
     - After
   * - ``bnv_trk_pipe`` (with the table and walker)
     - 619,287
     - 6,463 in the pipe, 18,212 in ``bnv_trk_table``, 20,388 in the
       shared group
   * - ``bnv_trk_cache``
     - 150,824
     - 87,933, with 59,826 in ``bnv_trk_lines`` and 10,903 in
       ``bnv_trk_park`` kept below it
   * - Rest (registers, DSM, format engine, DRAM master, back-end queue,
       own module)
     - 33,998
     - 33,998

The hand run before the timing changes below took 3.5 minutes to the end
of the fine passes (2.1 minutes with the shared groups) and 13.9 minutes
in ABC with the 16 groups mapped one by one, about 25 s each.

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
   * - ``bnv_alloc_tracker``
     - The cache's update stage: from the level 3 bit address
       (``o_top_rd_bit``) through the 2,048-bit level 3 read, the path bits
       of levels 2 and 1 and the 256-bit compares that decide each level's
       change, to ``w_dram_r``, ``w_line_r``, ``w_mask_r`` and ``w_ram_r``,
       39 levels, and from the operation through the step's clear range and
       the level 3 line select to the level 3 flops, 37 levels
     - -41.6 setup (TNS -4,133.7) and -20.0
     - Fixed in the RTL. The path bits are ANDs of bits read in parallel,
       and each level's change is chosen by its parent bit between two
       reductions that need no parent bit (``bnv_trk_path``). The step's
       clear range is decoded at the read stage into a register, and the
       level 3 line read uses the registered line (``a_top_line_early``
       checks both). The tracker then has +226.6 ps. The cache's RTL was
       the same as on the tree before, whose tracker had +137.9 ps at
       worst, and why the same path timed 180 ps worse after the pipe,
       table, group and walker changed was not found.
   * - ``bnv_cmd_table``
     - The validator's output register ``o_cmd.ns`` (73 loads) through the
       dispatch queue's read of the namespace write count and active bit by
       that index and a 13-bit compare in the push cycle, to the direct-path
       select that enables ``o_disp``, the prefetch buffer entries, its
       count and marks, 18 to 20 levels
     - -29.0 setup (TNS -9,049.4)
     - Fixed in the RTL. The validator keeps one flop that notes a counted
       write of the command's namespace entry while the command waits in its
       output register, and the queue takes that flop in place of the
       compare (``a_push_ns_changed`` checks the two agree on every push).
       The table then has +74.1 ps. ``AbortAgainTest``, the Abort and SQ
       deletion tests, ``NamespaceRewriteTest`` and ``NamespaceWrapTest``
       pass with it.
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
   * - ``bnv_alloc_tracker``
     - The decide stage of the cache: ``b_cline_r`` through the fill, held
       and in-flight selects of the three sets, the victim priority, the
       park decision and the allocation to the tag, park and miss writes,
       52 levels. Found on the hand run above with OpenSTA and
       ``syn/sta.tcl``, before the fix.
     - -529.3 setup (8,484 endpoints inside the cache)
     - Changed in the RTL, and the victim choice is off the path since (the
       hazard check is not, see the last row). The victim ways are chosen
       one cycle ahead for the
       operation that the decide stage holds next, from the lines still in
       flight after that cycle, and registered. Only the decide stage's own
       operation can make a way unusable in between, so its lines are left
       out of the choice for the operation behind it, and a way freed in
       between is used a cycle later (``a_victim_usable`` checks the
       registered way in every cycle). The level 3 bit is read for both
       operations that may be at the decide stage next.
   * - ``bnv_alloc_tracker``
     - ``i_dram_rid`` (522 ps input delay) through the miss line lookup and
       the bank choice of the read stage to the read stage's ready, the
       decide stage's move and its registers, 49 levels, and on to
       ``o_dram_rready`` (port to port)
     - -901.8 and -298.5 setup (1,515 endpoints)
     - Changed in the RTL. The port no longer reaches the decide stage, and
       the port-to-port path fails by 3.2 ps on one endpoint since, but the
       port still reaches the read stage (see the last row). The decide
       stage hands an operation over when the
       read stage will move, judged without the fills, and a second entry
       takes an operation that meets a fill on its bank. A fill waits while
       the write stage writes any bank, so the DRAM read ready no longer
       waits for the line lookup. ``LookupBurstTest`` drains in 489 cycles
       instead of 471 with it (bound 700), ``CacheRateTest`` gives 0.512
       lookups a cycle instead of 0.511, and the other figures of
       ``test_trk.py`` and the top-level tests are unchanged.
   * - ``bnv_alloc_tracker``
     - After the fixes above (``make synth`` of the tracker alone on the tree of the first fix,
       not in `Results`_). ``i_dram_rid`` through six buffers of its fanout, the
       miss line lookup and the fill's bank to the read stage's bank
       choice, the update stage registers and a line bank macro's address
       (37 levels), and inside the cache from the update stage's line
       numbers (``u_cline_r``) through the written and in-flight line sets,
       the decide stage's hazard check and park decision to the park
       entries (44 levels). Inside the pipe, 400 endpoints fail by at most
       25.9 ps, from ``c1_op_r`` through the 33-bit increment of the unit's
       16-block step in ``bnv_trk_table`` to every group's compare stage 2
       registers (29 levels), and ``i_dram_rid`` to ``o_dram_rready`` by
       3.2 ps.
     - -378.9 setup (350 endpoints from the port, 4,433 inside the cache,
       400 inside the pipe, 1 port to port), TNS -422,333.8
     - Changed in the RTL. Read responses pass a two-entry register slice
       (``u_rq`` in ``bnv_trk_dram``) before the cache, so the fill's ID,
       data and valid start from flops and ``o_dram_rready`` is the slice's
       own room, at one more cycle on every fill. The decide stage's hazard
       check is made a cycle ahead (``bnv_trk_ahead``). Each line of the
       operation that will be at the decide stage next is compared with the
       line of the same level in every stage as it will be after the cycle,
       and the result is registered, so the line sets are off the path. A
       line belongs to the sets of one level, so this equals the check
       through the line sets, which ``a_write_ahead`` asserts in every
       cycle. The replay stage compares its lines level by level in the same
       way (``a_replay_write``). The step increment is added at issue and
       registered with the operation (``c1_next_r`` in ``bnv_trk_pipe``).
       The 27 tests of ``test_trk.py`` pass, with figures at most 8 cycles
       (1.3%) slower from the added fill cycle (``LookupBurstTest`` 494
       cycles, ``CacheRateTest`` 0.507 lookups a cycle), and so do the seven
       ``trk_order`` proofs of ``make formal``. At the top level
       ``DsmTest`` (557 cycles), ``ReadWriteTest`` (idle read 133 cycles in
       the controller, 132 before) and ``HardResetTest`` pass, and
       ``SqeBurstTest`` (3.92 cycles a command) and ``FrontendBurstTest``
       (slot bind 0.356 a cycle while offered) still fail as listed in
       ``doc/known_issues.rst``, all run with ``BNV_COVERAGE=0``.
   * - ``bnv_alloc_tracker``
     - After the fixes above (the tracker row in `Results`_).
       From the update stage's operation (``u_op_r``) through six buffers of
       its fanout, its written levels, the registered hazard compare, the
       park decision and the decide stage's load to the look-ahead's match
       registers, the victim registers, the miss lanes and identifiers, the
       decide stage registers and the park entries (35 to 40 levels). From
       the R slice's head through the miss line lookup and the fill's bank
       to a line bank macro address by 61.3 ps (24 endpoints, 40 levels),
       and one endpoint from the cache to ``bnv_trk_dram`` by 4.8 ps. The
       port paths and the pipe path are gone.
     - -233.1 setup (1,038 inside the cache, 24 from ``bnv_trk_dram``,
       1 into it), TNS -25,944.3
     - Not fixed. The endpoints past the victim choice (``victim_dirty_r``
       by 232.7 ps, the miss lanes and identifiers) come from the update
       stage's operation through the in-flight lines after the cycle
       (``o_busy_next``, which frees a leaving lookup's lines) into both
       victim choices. A change that registered the look-ahead's compares
       with the stage moves and the load, and rebuilt the stages' written
       levels from registers of their own, took the look-ahead's registers
       off the path. Synthesized and timed the same way (615,048 cells,
       11.9 minutes, load 3.8 to 5.9), it failed by 282.2 ps (TNS
       -39,326.1) on the victim path, so it was taken out again. The fill
       from the R slice to a bank address and the write-back address into
       ``bnv_trk_dram`` were also left. The next two rows fix all three.
   * - ``bnv_alloc_tracker``
     - After the cache's decisions were moved onto registers (first run of
       the redesign below). From ``pend_tail_r`` in ``bnv_trk_dram``
       through ``o_wr_ready``, the write stage's bank write, the fill and
       write-back bank checks and the read stage's issue to a line bank
       macro address (43 levels). From ``o_base`` through the reload
       address adder and the DRAM master's pending-write compare to its
       read identifiers (``rd_live_r``). From the update stage's line
       numbers through the line set of the lines in flight and the victim
       choice to ``victim_dirty_r`` (35 levels).
     - -208.6, -96.6 and -81.1 setup (563, 104 and 4 endpoints), TNS
       -21,860.9
     - Fixed in the RTL. The write stage keeps its bank while it waits for
       the DRAM write port, so the bank choice no longer waits for
       ``o_wr_ready``. The reload read address is registered a cycle ahead
       in ``bnv_trk_flush``. The victim choice compares the 20 lines in
       flight with the four ways of a set by number instead of decoding
       them into a line set.
   * - ``bnv_alloc_tracker``
     - The cache redesign. Every decision of the decide stage starts from
       registers of the cycle before: the victim ways leave out every line
       held in the cycle before (a released line is used a cycle later),
       the read intake has two entries and a registered ready, the write
       hazard compares the stages' registered lines and control copies (the
       update stage's ``u_op_r`` drives only its datapath), a DRAM fill is
       registered with its line before it takes a bank, and the write
       stage's DRAM addresses and the write-back address are registers.
       ``bnv_trk_ahead`` is gone. The rules are given in the tracker
       protocol document, section Cache stage rules.
     - +23.5 setup at WC, no failing endpoint
       (``BNV_SYNTH_BLOCKS=bnv_alloc_tracker BNV_SYNTH_JOBS=1
       BNV_SYNTH_CORES=1 make synth``), +865.4 at BC
     - The worst path now runs from the R slice's head through the miss
       line lookup and the tag line to the failed-read address
       (``o_rd_err_addr``, 38 levels), then from the table's group valid
       flags to ``bnv_trk_dsm`` (+59.0) and from the stages' lines through
       the decide stage to the operation queue's count (+89.2). Hold at BC
       fails only on flop-to-macro pins (-11.6 ps, 117 endpoints, see the
       row on macro pins below). The tracker bench (``test_trk.py``, 29
       cases passing and ``PendingWriteReadTest`` failing as expected), the seven ``trk_order`` tasks of ``formal/trk_order.sby``
       and ``ReadWriteTest``, ``LoadedReadTest``, ``DsmTest``,
       ``DsmRandomTest`` and ``HardResetTest`` pass on this RTL, with
       ``BNV_COVERAGE=0``.
   * - ``bnv_alloc_tracker``
     - After the cache redesign, on the tree that added the cache of this
       release. From the pending table's group valid flags (``o_valid`` in
       ``bnv_trk_group``) through the free-entry flags, the pipe's issue
       choice and the insert ready into the DSM engine's feed, range and
       return registers and the format engine's piece registers, 37 to 40
       levels. An earlier run of the same RTL of these modules had +59.0
       ps on this path, so its slack depended on the mapping alone.
     - -92.4 setup (50 endpoints in ``bnv_trk_dsm``, 36 in
       ``bnv_trk_fmt``), TNS -2,454.8
     - Fixed in the RTL. Inserts enter a two-entry skid buffer in
       ``bnv_trk_pipe`` whose ready is its own count, so the engines'
       handshake starts from flops. A run with the buffer alone gave +22.5
       ps, with the worst path from the valid flags through the issue
       choice and the step increment to ``c1_next_r`` (33 levels). The
       table now also gives its free entries as a registered count, capped
       at three and reduced by the allocation of its cycle, and a
       registered empty flag, and the 16-block step of each source is added
       ahead of the issue choice. That run (the tracker row in `Results`_)
       has +23.5 ps at WC and no failing endpoint. Its worst path runs
       from ``bnv_trk_dram`` through the miss line lookup to the failed-read
       address (``o_rd_err_addr``, 38 levels), and the pipe's worst from
       ``c1_op_r`` to the table's compare stage 1 registers (+214.8). An
       OpenSTA query on the same netlist finds no path from the valid flags
       into the DSM or format engine, and the valid flags' worst path ends
       at the registered free count (+573.0). The 36 cases of
       ``test_trk.py`` and the seven ``trk_order`` tasks of
       ``formal/trk_order.sby`` pass. ``Dsm256MaxTest`` takes 538 cycles
       (537 before) and its second job behind a full table 5,696 (5,711),
       and ``FullTableWriteTest`` inserts into a full table in 38 cycles
       (36). At the top level ``DsmTest`` posts the 256-range CQE 563
       cycles after the range list (562 before) and ``HardResetTest``
       passes, both with ``BNV_COVERAGE=0``.
   * - ``bnv_cmd_table``
     - ``i_sq_enabled`` through the dispatch queue's head check, the merge of
       queue failures with ``done`` (one net of 66 loads) and the Abort's
       same-cycle end check to ``o_probe_valid``, the queue's and the
       validator's probe marks, the Abort state and ``o_cancel_valid``, 24
       to 34 levels
     - -2,906.0 setup (about 50 endpoints)
     - Fixed in the RTL. The queue hands failures on from a register, the
       merge takes its turn from a flop, ``o_cancel`` is registered, and a
       probe waits for a same-cycle command end only in its cancel, because
       such a command is in neither the validator nor the queue.
   * - ``bnv_cmd_table``
     - The merged command end to the read address of all 64 macros of the
       completion context RAM, and the SQE port through the set hash and
       the Abort's port choice to the read address of all 40 macros of the
       key RAM
     - -1,926.7 and -657.0 setup (455 and 291 endpoints)
     - Fixed in the RTL. The completion stage registers the end before the
       context read, and an entry stage holds each SQE, so the key RAM is
       read from flops, steered by the Abort's lookup state.
   * - ``bnv_cmd_table``
     - The key stage's set hash (47 loads, 40 of them write address pins)
       through the compare to the key RAM's write data, the validator's
       438 first-stage enables and ``s1_valid_r``, and the validator's
       status through ``route_dispatch`` (38 loads across kept blocks) to
       the dispatch queue's output register
     - -1,157.5 to -670.3 setup (about 4,500 endpoints)
     - Fixed in the RTL. The set is registered at its read, the validator's
       first stage loads whenever it is empty, the validator gives a
       registered success flag, both namespace entries are read before the
       choice, and only the tag pool and namespace table stay kept. A
       second run still failed by -40.3 ps from the registered set through
       the compare to the key RAM's write data (8 macro pins a bit), so the
       inserted line is now written one cycle later from flops and forwarded
       to a read in that cycle. The third run has +24.3 ps of WC setup
       slack. Its worst path runs from the validator's output register
       through the push decision to the prefetch buffer, 20 levels.
   * - ``bnv_cpl_engine``, ``bnv_exc``, ``bnv_walker``, ``bnv_sq_arb``,
       ``bnv_host_dma``, ``bnv_cmd_table``, ``bnv_be_sched``
     - A flop or input port wired straight to a macro address or data pin
       (``u_cq_state.u_base_hi``, now ``u_cq_state.u_cq``, ``u_msix_table.u_table``,
       ``u_wdog.u_start_ram``, the walker lanes' ``u_frame_ram`` from
       ``i_list_beat``, the arbiter's
       ``u_base_hi`` from ``i_cfg_wr``, and in the DMA engine 334 pins of
       ``u_place.u_ctx_ram``, ``u_park.u_store`` and the read side's return
       buffers, the command table's flag RAMs, the scheduler's ring RAM from
       ``u_ctl.o_unit`` and its context RAMs from ``i_disp``), 0 levels
     - -8.6 to -11.9 hold at BC
     - Not an RTL path. The macro views ask for 50 ps of hold, more than a
       flop's clock-to-output at BC (48 ps) less the 10 ps of hold
       uncertainty. The flow's hold repair after clock tree synthesis adds
       the delay, and ``make pnr`` checks the hold slack after it. In the
       layout of the exception path the hold slack after that repair is
       +4.6 ps at BC.
   * - ``bnv_host_dma``
     - The placement's read state (``cur_addr_r``) through the read sizing,
       the AR arbitration of ``u_rd`` and ``o_chunk_issue`` to the per-slot
       read counts of ``u_place.u_units``, 40 levels
     - -255.4 setup (1,808 endpoints)
     - Fixed in the RTL. The next placement read is sized a cycle ahead from
       registers (the queued segment's first read and the read after the
       current one), so the read offered to the arbiter comes from flops.
   * - ``bnv_host_dma``
     - The placement segment queue's read pointer through a chain of eight
       buffers to its 150-bit read mux, the merge lookup, ``seg_pop`` and the
       merge entry and unit tag writes, 40 levels, and the list client's
       ``remain_r`` through its read sizing and the AR arbitration to the
       placement read state, 36 levels
     - -85.7 setup (after the fix above)
     - Fixed in the RTL. The segment queue is two registers with the head
       in flops, the unit accounting takes an accepted segment a cycle
       later, and the fetch and list clients size their next read a cycle
       ahead.
   * - ``bnv_host_dma``
     - ``u_rd.r_id_r`` through the 128-way mux of the first-beat flags and
       the beat adder to the write address of the fetch store and list
       reorder buffer macros, 18 levels
     - -37.3 setup (after the fixes above)
     - Fixed in the RTL. The flag is read with the tag RAMs in the cycle of
       the R beat. The engine then has +131.5 ps of WC setup slack and no
       failing setup endpoint. Its worst path runs from ``i_host_arready``
       through the AR arbitration to the placement read state, 22 levels.
   * - ``bnv_walker``
     - ``i_ctx`` (522 ps input delay) through the write-back mux to the write
       address and data of all 160 macros of the context RAM (then one
       ``u_ctx_ram``), 2 levels, one net with 160 loads
     - -1,512.6 setup (1,120 endpoints)
     - Fixed in the RTL. Every RAM write (a context or a lane's write-back)
       now passes a write stage register, and the RAM is split into eight
       banks of 512 x 318 by the upper tag bits, each with its own write
       enable and address registers (20 macros a copy, and each wdata bit
       drives 32 macro pins). The copies load only on their own bank's
       writes, and the netlist keeps all eight sets (160 flops). A context taken with
       the unit request for its tag is still in the write stage when the
       bank is read, so the lane is loaded from a copy of the write stage
       then (``a_load_word`` checks every loaded word against a mirror of
       the RAM without the stage).
   * - ``bnv_walker``
     - ``xfer_r`` tag bit 0 to the read address of all 160 macros, the lane
       tags and itself, 2 to 3 levels, 193 loads, and on to every lane's
       ``u_xfer_fifo`` (-49.2, 28 endpoints a lane)
     - -217.8 setup (63 endpoints), -49.2 (224)
     - Fixed in the RTL. Each bank has its own read address and read enable
       registers, loaded as the unit request is taken, and the bank is read
       in every cycle the request is held. ``xfer_r`` now drives only the
       lanes and the bypass compare.
   * - ``bnv_walker``
     - ``i_ctrl.stop`` through the lanes' list read requests, the read
       round robin and the grant back into every lane's descriptor
       prefetch (its read discard count ``drop_r``, ``count_r``,
       ``fetch_addr_r``, ``state_r``), 29 to 34 levels
     - -57.0 to -198.8 setup (about 1,100 endpoints)
     - Fixed in the RTL. Stop and clear are registered in the walker, in
       each lane and in the segmenter, so everything is emptied one cycle
       later. The accept of a unit request still uses the input, and
       segments, unit errors and list reads are masked with the registered
       copy, so the ports behave as the interface states. The same path
       from the registered copy has +186.9 ps.

   * - ``bnv_be_sched``
     - ``u_rsp.w_trk_r`` through the 128-way retire pick, ``o_release_busy``,
       the lookahead's bind and ``o_issued`` to the 32-bit ``issued_r``
       adder, and through the bind to every slot field and the context
       error flags, 28 to 44 levels
     - -428.1 setup (6,559 endpoints)
     - Fixed in the RTL. The retire pick is registered and the slot
       retires in the next cycle. Only the retire clears a slot's
       readiness, so the pick is still valid then, and the slot retiring
       now is left out of the next pick. The issued-unit pulse is
       registered before the counter.
   * - ``bnv_be_sched``
     - ``i_be_rsp`` through the generation match to the per-slot first
       error (``u_rsp.u_status.status_r``), 30 levels
     - -257.3 setup (1,662 endpoints)
     - Fixed in the RTL. The ten status sources are registered before the
       per-slot write. A slot retires at least two cycles after its last
       event, so the status is in place when it is read.
   * - ``bnv_be_sched``
     - ``i_trk_rsp_valid`` through the lookahead's pass-through FIFOs to
       ``o_idle``, 18 levels, input to output
     - -23.6 setup (1 endpoint)
     - Fixed in the RTL. Idle looks at the queued entries of those FIFOs,
       because an entry passing through comes from a bind, which needs a
       ring that is not empty.
   * - ``bnv_be_sched``
     - ``i_trk_rsp`` (the lookup answer's unit number) through the compare
       with the ring head, the bind and ``o_alloc_ready``, and on to every
       slot field, 17 to 25 levels
     - -114.3 setup (6,140 endpoints)
     - Fixed in the RTL. A lookup answer is used from the cycle after it
       arrives. The idle 4 KiB read takes 137 cycles in the controller
       with it (136 before), and the last two runs have +29.9 ps of WC
       setup slack with no failing endpoint. Its worst path runs from the ring
       RAM's read clock through the bind to ``u_rsp.in_use_r``, 31 levels.

The walker's timing was checked with ``BNV_STA_ONLY=1 make synth`` after a
synthesis of the walker alone (see `Results`_). It has no failing setup
endpoint at WC, and its worst path is now ``i_list_beat_valid`` to
``o_list_beat_ready`` (+110.6 ps, 15 levels), followed by the segmenter's
extent position to a lane's extent credits (+129.7 ps, 31 levels). The
lane adds a taken extent back to those credits as a last select, because
the segmenter's ready arrives late. Hold fails only where an input or flop
is wired straight to a macro pin (-10.0 ps at BC, ``i_list_beat`` to the
lanes' frame RAMs). ``test_walk.py`` (all 30 cases with SGL and the six
without), the walker's mutants M08 and M40, the ``xerr_reset`` proof and
23 top-level tests that use the walker (``ReadWriteTest``,
``LargeTransferTest``, the SGL, PRP offset, metadata, disable, hard reset
and first-cycle reset tests) pass with the three changes, run with
coverage off.

High-fanout nets are not buffered before placement, so the slack of a path
through one (a RAM address to 160 macros, for example) improves once the
placement repair has built its buffer tree. Inside a unit's modules the
mapper limits fanout to about ten with buffers, but not on a net that
leaves a kept module or ends on macro pins, so such nets are split in the
RTL.

Layout
------

The full design is far past 40,000 cells, so the release layout is run unit
by unit. ``make pnr`` lays out the units listed in ``BNV_PNR_UNITS`` of
``syn/config.mk`` one after another, each from the same configuration and
SDC as synthesis, and ``BNV_TOP=<unit> make pnr`` lays out only that unit.
A unit of more than 40,000 cells at full size is laid out at the reduced
sizes of ``syn/sizes.mk`` (see `Layout sizes`_), and the DMA engine and the
tracker, which stay past the limit at those sizes, are laid out as their
parts.

- Every unit is synthesized by the layout flow first, with the parameters
  of its ``BNV_LAYOUT_PARAMS_<unit>`` line if it has one. If its netlist
  has more than 40,000 cells, the run stops there, and ``make pnr`` names
  the unit and fails.
- A unit under the limit runs to the final layout (floorplan at 40 % core
  utilization, placement, clock tree, global and detailed routing, fill and
  RC extraction).

Only one layout runs at a time, on at most four cores (``BNV_PNR_CORES``),
because one detailed route of 35,000 cells needs about 8 GB. Each unit has a
folder ``build/pnr/<unit>/`` with the flow's work area, ``flow.log``,
``sizes.txt`` (the parameters that the unit was laid out with), ``time.txt`` (wall time in seconds and peak memory of the largest step in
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

Layout sizes
~~~~~~~~~~~~

A unit of more than 40,000 cells is laid out with the reduced sizes of
``syn/sizes.mk``, which the layout flow passes to it as top parameters. The
ports keep their full widths, and every structure that the parameters size
shrinks with them. The layout-size cells were counted by the synthesis step
of the layout flow alone (``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=$PWD/syn/config.mk BNV_TOP=<unit> BNV_LAYOUT_SIZE=1
NUM_CORES=1 synth``), and the full-size cells are those of `Results`_.

The RAMs that are on macros at full size stay on macros at the layout size
(``MACRO``, see `Memory macros`_). A synthesis of the command table without
that, which also indexed the SQ state by the full SQID, gave 54,862 cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout parameters
     - Cells, full size
     - Cells, layout size
     - What scales
   * - ``bnv_cpl_engine``
     - ``QUEUES`` 9, ``VECTORS`` 9
     - 60,215
     - 28,740
     - The per-CQ flags, the CQ word, head, view, SQ to CQ map and SQ head
       RAMs, the per-vector coalescing, pending, mask and message bits, the
       coalescing count and time-stamp RAMs and the MSI-X table, with their
       index widths. At nine entries every one of these RAMs is below the
       wrapper's macro threshold and is built from flops.
   * - ``bnv_cmd_table``
     - ``QUEUES`` 9, ``TAGS`` 256, ``NAMESPACES`` 4
     - 75,040
     - 32,353
     - The tag pool, the dispatch queue and its push and pop flags, the
       completion context and the key table (a quarter as many sets as
       tags, eight ways each), the namespace table and its lookups, and the
       SQ state checks, with their index and tag widths. About 5,000 flops
       of the SQE, validator, queue and completion stages do not scale with
       any size, which keeps the unit above 30,000 cells.
   * - ``bnv_walker``
     - ``LANES`` 1, ``TAGS`` 256, ``EXT_DEPTH`` 4, ``UNIT_DEPTH`` 2
     - 378,513
     - 27,089 (area 7,411 um\ :sup:`2`, 4,447 flops, 10
       ``fakeregfile_128x64`` and 4 ``fakeregfile_64x64``)
     - The lanes, the walk state RAM (one bank of 256 rows), the tag
       registers, and each lane's extent FIFO, unit queue and queue of
       resolved units
   * - ``bnv_alloc_tracker``
     - ``NAMESPACES`` 4, ``ENTRIES`` 8, ``SETS`` 16, ``PARK_DEPTH`` 8,
       ``MISS_IDS`` 8, ``WAIT_DEPTH`` 4
     - 615,624
     - 203,635, past the limit, so laid out as 16 parts (see below)
     - The pending table (one group of 8 entries, 8,545 cells, and the
       table's own 2,471), the cache tags, flags and victim choice (64
       lines), the park (6,234), the miss identifiers, the waiting queue and
       the format engine's namespace read (6,574)

   * - ``bnv_be_sched``
     - ``QUEUES`` 9, ``SLOTS`` 16, ``CONTEXTS`` 32, ``PI_EN`` 0
     - 187,811
     - 39,967 (8,173 um\ :sup:`2` with 12 ``fakeregfile_64x64``)
     - Per-slot state, picks and statuses, the per-slot RAMs, the lookahead
       ring (one entry per slot), per-context flags, the Abort tag match and
       the context RAMs, per-SQ epochs and statuses

   * - ``bnv_sq_arb``
     - ``QUEUES`` 9, ``TAGS`` 256, ``ENTRIES`` 8
     - 167,351
     - 27,111 (28,731 with 16 entries: 5,099 flops, 4,061 um\ :sup:`2`,
       no macro)
     - The queue RAMs, every per-queue register and counter, the pickers and
       their index widths follow ``QUEUES``. The credit and BUSY counters
       follow ``TAGS``. ``ENTRIES`` sizes the outstanding-fetch table, and
       the top allows at most half of the DMA engine's read tags (see
       ``doc/design_review.rst``, LS-1). With its full 32 entries the unit
       had 32,728 cells, of which the table took 7,266 in a run that kept
       it as a module of its own. The fetch
       control, return path and beat FIFO (about 13,500 cells) do not
       scale. At the full sizes the same step gives 165,447 cells and
       25,124 flops, against 165,426 cells before the size parameters.
   * - ``bnv_data_buf``
     - ``SLOTS`` 16, ``BANKS`` 8
     - 108,907
     - 17,112 (1,339 flops, 25,674 um\ :sup:`2` with 8
       ``fakeram7_256x256`` and 1 ``fakeram7_64x256``)
     - ``SLOTS`` sets the free list, the generations, the cut-through
       counts and the RAM depths. The bank array (94,700 cells at full
       size) is the write-data and address muxes of every bank and an AND-OR
       over every bank for each read port, so it follows the bank count and
       not the slots. ``BANKS`` reduces it to 8 data banks, each one a full
       256-row macro, and ``bnv_buf_banks`` is 14,837 cells. At the full
       sizes the same step gives 108,772 cells, 3,143 flops and 65
       ``fakeram7_256x256``.
   * - ``bnv_host_dma``
     - ``SLOTS`` 16, ``RD_TAGS`` 16, ``PARK_ENTRIES`` 64
     - 175,944
     - 106,628 (park 11,490, placement 22,545, merge 9,603, unit
       accounting 2,077, read side 23,307, write side 37,588), past the
       limit
     - The park's slot flags, lists, queues and entries, the read tags with
       their state and context, and the per-slot read counts. The write
       side, the placement and merge data paths and the read side's return
       buffers do not scale.

Most of the walker's cells sit in its lanes. A lane at full size keeps
three flop FIFOs, the extent FIFO (32 x 84 bits), the unit queue
(8 x 271 bits) and the queue of resolved units (8 x 43 bits), and these
took 28,600 of the lane's 44,000 cells in a run of two lanes with the
FIFOs kept as modules. Its front end, resolver and descriptor prefetch
took 14,500 cells more, which no size parameter changes. ``EXT_DEPTH`` and
``UNIT_DEPTH`` therefore set the depths of these FIFOs, with today's
depths as their defaults. The extent FIFO needs at least three entries,
because a unit reserves up to three page extents, or two and a metadata
extent, before its front end pushes it.

Even with the shallow FIFOs, two lanes come to 47,594 cells (lanes of
19,569 and 19,467, the segmenter 2,928 and the rest 5,630), which is past
the 40,000-cell limit. The layout size therefore has one lane
(``LAYOUT_WALK_LANES`` 1), at 27,089 cells (the lane 19,419, the
segmenter 3,101 and the rest 4,569). One lane holds one command at a
time, so a unit of another command waits until the lane has written its
command back. The walker bench runs at this size without its four rate
tests (see Walker bench in ``dv/README.rst``).

At full size, the same synthesis step with ``BNV_LAYOUT_SIZE=0`` gave
379,065 cells, 61,612 flops, 101,989 um\ :sup:`2` and the macros of the
table above, against 378,513 cells in that table. The run at full size
took 30.7 minutes at a load of 14.9 to 25.9, the run at the layout size
2.1 minutes at a load of 7.0 to 14.1, and the two-lane run 5.8 minutes.

The tracker takes three unit parameters besides the three size parameters
of the top. ``PARK_DEPTH`` (48), ``MISS_IDS`` (48) and ``WAIT_DEPTH`` (28)
size the parked operations, the line reads in flight and the operations
waiting for the cache's compare stage. None of them follows the cache's
set count, and together they hold about 12,000 flops at full size.
``LAYOUT_TRK_SETS`` is 16 rather than 8, because each of the four line
banks then holds 16 lines and stays on a ``fakeram7_64x256`` macro. With 8
sets a bank holds 8 lines, which is below the 4,096 bits of the RAM
wrapper's macro rule, and the four banks would take 8,192 flops.
``LAYOUT_TRK_ENTRIES`` is 8 rather than 32, because the pending table costs
about 1,100 cells an entry, so 32 entries in one group would take about
36,000 cells on their own.

At the layout size most of the tracker does not follow any size parameter.
Level 3 of the bitmap stays at 4,096 bits in flops, because it covers the
whole 36-bit global block space and the decide stage reads two of its bits
in every cycle. The read, update and write stages (``bnv_trk_lines``) work
on three 256-bit lines at a time. The DRAM master, the DSM engine, the
registers with the rule and read-only tables and the pipeline have no
per-entry structure that the parameters size. The whole tracker therefore
stays past the limit, at 203,635 cells, and ``make pnr`` lays it out as the
16 parts of the table below, each with the parameters that the tracker
passes it at these sizes.

Level 3 is held in two alike halves of eight lines (``bnv_trk_top``), and
each half answers the level 3 reads itself: two bits for the decide stage,
and a bit and a line for the update stage. Each stage picks the half of its
reads. Before, the decide and update stages took all 4,096 bits as ports
and built their own read muxes, and the update stages alone came to 52,399
cells. Both halves are one module, which ``syn/keep.tcl`` maps once
(``BNV_SHARE``) and ``make pnr`` lays out once. The cache's operation
queues (``bnv_trk_queue``) and the tracker's answer merge and error record
queue (``bnv_trk_out``) are modules of their own too, so that little of
the tracker is in no part. Lines stay 256 bits wide and level 3 stays in
flops, so no size parameter or RAM was needed for the layout. The tracker
bench (``dv/unit/trk/test_trk.py``, 36 tests), ``make lint-default``,
``make lint-layout``, ``make elab-default``, the six layout-size
top-level tests (``test_top.py -k test_layout``) and four default-build
top-level tests (``ReadWriteTest``, ``DsmTest``, ``DsmRandomTest`` and
``HardResetTest``) pass with this change. The rest of ``make test`` was not
run.

.. list-table:: Tracker parts at the layout sizes
   :header-rows: 1

   * - Part
     - Layout parameters
     - Cells alone
     - Cells in the tracker
     - Contains
   * - ``bnv_trk_regs``
     - none
     - 10,807
     - 10,689
     - Configuration registers, DSM limits, rule and read-only tables
   * - ``bnv_trk_dsm``
     - none
     - 13,737
     - 13,823
     - Dataset Management engine
   * - ``bnv_trk_fmt``
     - ``NAMESPACES`` 4
     - 6,688
     - 6,573
     - Namespace format engine and the insert and hint ports that it shares with the DSM engine
   * - ``bnv_trk_pipe``
     - ``ENTRIES`` 8
     - 18,816
     - 18,873
     - Operation pipeline, pending table (one group of 8 entries, kept as in the tracker) and walker
   * - ``bnv_trk_breq``
     - none
     - 2,659
     - 2,665
     - Back-end request queue
   * - ``bnv_trk_dram``
     - none
     - 10,876
     - 10,959
     - Bitmap DRAM master
   * - ``bnv_trk_out``
     - none
     - 1,623
     - 1,664
     - Answer merge and error record queue
   * - ``bnv_trk_queue``
     - ``WAIT_DEPTH`` 4
     - 5,079
     - 5,288
     - Operation queues in front of the compare stage
   * - ``bnv_trk_decide``
     - ``SETS`` 16, ``PARK_W`` 3
     - 9,784
     - 9,657
     - Compare and decide stages and the choice of the read intake's operation
   * - ``bnv_trk_tags``
     - ``SETS`` 16, ``PARK_W`` 3
     - 8,521
     - 8,572
     - Tags, dirty and fill flags, park tails and victim pointers of 64 lines
   * - ``bnv_trk_top``
     - none
     - 27,849
     - 27,820 in each of two instances
     - Half of level 3 (8 lines of 256 bits) and its three bit reads and one line read
   * - ``bnv_trk_park``
     - ``DEPTH`` 8, ``SETS`` 16
     - 6,598
     - 6,234
     - Parked operations
   * - ``bnv_trk_miss``
     - ``IDS`` 8, ``SETS`` 16
     - 3,344
     - 3,773
     - Miss identifiers and the DRAM read port
   * - ``bnv_trk_fill``
     - ``SETS`` 16
     - 5,962
     - 5,932
     - Line fills and zero fills
   * - ``bnv_trk_lines``
     - ``SETS`` 16
     - 37,259
     - 37,432
     - Line banks (4 ``fakeram7_64x256``), read intake, read, update and write stages and answer queues
   * - ``bnv_trk_flush``
     - ``SETS`` 16
     - 5,717
     - 5,716
     - Write-back, drain scan and level 3 reload

The cells alone were counted by the synthesis step of the layout flow on
each part (``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk
BNV_TOP=<part> BNV_LAYOUT_SIZE=1 NUM_CORES=1 synth``), and the cells in the
tracker by the same step on the whole tracker
(``BNV_TOP=bnv_alloc_tracker``). In that netlist the parts add up to
203,490 cells, with the level 3 half counted twice. The other 145
cells are in no part: 22 in the tracker's own module (the DSM
engine's job hold and the idle and event outputs) and 123 in the
cache's own module (the replay stage register, the level 3 write enables
of each half, and the busy and idle flags). The widest part is
``bnv_trk_lines``, 37,259 cells and about 2,700 below the limit,
so a change that adds logic to the line stages must be checked at this
size again. Each part was synthesized on one core at a load of 11 to 19
from layouts and other jobs, in 28 to 108 s, and the whole tracker in
265 s.

Before the tracker was split into parts, the same synthesis step at full
size (``BNV_LAYOUT_SIZE=0``) gave 615,452 cells against the 615,624 of the
Results table. It was not run again after the split. The cache, its line stages
and park, the format engine and the table group come out cell for cell the
same, and the DSM engine, the pipeline and the table differ by under 2 %.

Before the split, the run at the layout size took 23.8 minutes of wall
time (9.4 minutes of CPU time) at a load of 16 to 25 from other jobs on the
machine. After it, the whole tracker's netlist at the layout size has an
area of 32,342 um\ :sup:`2`, of which 6,070 are the four
``fakeram7_64x256`` line banks, and 22,663 flops.

The scheduler is laid out without its protection engine, whose two sides
``bnv_pi_rd`` and ``bnv_pi_wr`` are laid out as units of their own. With
the engine the same synthesis gives 61,462 cells, because its two sides
come to about 23,300 cells at any size. The read and write data paths
(their beat FIFOs, the fill mux and the Compare engine) do not scale either.
The 39,967 cells are only 33 below the flow's limit of 40,000, so a change
that adds logic to the scheduler must be checked at this size again.
Without the engine the parts are the read path 8,384,
the write path 6,277, ``bnv_sched_rsp`` 6,950 with ``bnv_sched_slot_status``
5,088 below it, ``bnv_sched_ctl`` 4,995 with ``bnv_sched_cam`` 1,971 and
``bnv_sched_count`` 1,909 below it, the lookahead 3,628 and the tracker port
547. Every RAM that is a macro at full size stays on a macro
(``MACRO``, see `Memory macros`_). The run took 5.7 minutes at a load
of 21.6 to 25.4, with the layout-size run with the engine (5.8 minutes) just
before it. The same synthesis step at full size (``BNV_LAYOUT_SIZE=0``, with
the engine) gives 189,220 cells and 30,344 um\ :sup:`2` with 20
``fakeregfile_128x64``, against 187,811 cells and 30,215 um\ :sup:`2` in
`Results`_. It took 31 minutes at a load of 15.6 to 25.5.


With the default sizes, ``BNV_SYNTH_BLOCKS=bnv_host_dma make synth`` gives
the DMA engine 175,969 cells and 27,754 flops, against 175,975 and 27,754
from the same RTL before the size parameters. At the layout sizes it has
15,654 flops, and its synthesis took 267 s at a load of about 23. Both
netlists leave reset with every control output known in ``UnitResetTest``
(``BNV_GLS_TOP=bnv_host_dma make gls``, with ``BNV_GLS_SYN=build/pnr`` for
the layout size).

``PARK_ENTRIES`` is a parameter of ``bnv_host_dma`` alone, because the park
does not scale with the slots. At 256 entries its next pointers and free
list (2,048 bits each) are flops, and 64 entries keep four entries a slot
and the entry store (64 x 112 bits) on a macro.

The DMA engine stays past the limit at the layout sizes. The write side,
the placement and the merge entries (69,736 cells together) hardly change
with the sizes, because they are mostly 256-bit data paths: the write
side's slot-word FIFO, byte shifter and beat queue, and the placement's
rotate and merge stages. Each of the four parts of this netlist has fewer
than 40,000 cells (the placement 34,225 with its merge entries and unit
accounting), so ``make pnr`` lays out the engine as its four parts,
``bnv_dma_rd``, ``bnv_dma_place``, ``bnv_dma_park`` and ``bnv_dma_wr``,
each with the engine's layout sizes. Only the engine's own glue, 18 cells
in this netlist, is in none of them.

Layout results
~~~~~~~~~~~~~~

The layouts below were run with ``BNV_TOP=<unit> make pnr``, each in a
clone of this tree, and ``syn/pnr_report.py`` read them together. The same
eight-core machine ran synthesis, simulations and other layouts beside them,
up to six at once, so the run times are not run-time figures. The load
column gives the one-minute load average sampled once a minute during each
run. Slacks are in ps, with the extracted parasitics of the final layout.
The scheduler's splitter was laid out from a clone that holds this tree's
RTL of it, with one synthesis beside it and the load at most 4.2. The
tracker's DRAM master and pipeline and the DMA engine's park were laid
out from clones that hold this tree's RTL of those parts, and the
completion engine, the walker and the scheduler's look-ahead from clones
of an earlier tree whose RTL of those units is the same as this tree's. The register file,
both protection-engine sides and the exception path were laid out from
earlier trees, and their RTL has not changed since, except for two
parameters of the shared FIFO and RAM wrappers whose defaults keep the old
logic. The SQ arbiter and the scheduler's read and write paths were laid
out from earlier trees whose RTL of those units is the same as this
tree's. The
scheduler's read path and look-ahead are laid out with the protection
engine (``PI_EN`` 1, see `Layout sizes`_).

.. list-table::
   :header-rows: 1

   * - Unit
     - Sizes
     - Routed nets, DRC
     - Setup WNS / TNS, WC
     - Setup WNS / TNS, BC
     - Hold WNS, WC / BC
     - Cell / macro area (um\ :sup:`2`), utilization
     - Run time, peak memory
     - Load
   * - ``bnv_exc``
     - full
     - 13,437 of 13,437, 0
     - +406.9 / 0
     - +582.5 / 0
     - +38.7 / +4.6
     - 1,906 / 281, 41.3 %
     - 62 min, 5.4 GiB
     - 0.8 to 25.7 (mean 18.7)
   * - ``bnv_pi_rd``
     - full
     - 12,180 of 12,180, 0
     - +331.3 / 0
     - +528.8 / 0
     - +43.0 / +31.0
     - 1,806 / 0, 42.2 %
     - 38 min, 4.4 GiB
     - 3.0 to 13.6 (mean 7.5)
   * - ``bnv_pi_wr``
     - full
     - 12,100 of 12,100, 0
     - +372.9 / 0
     - +539.2 / 0
     - +43.4 / +32.4
     - 1,794 / 0, 42.3 %
     - 35 min, 4.4 GiB
     - 3.1 to 18.9 (mean 9.5)
   * - ``bnv_regs``
     - full
     - 18,545 of 18,545, 0
     - +254.5 / 0
     - +483.2 / 0
     - +50.0 / +26.4
     - 2,577 / 0, 42.6 %
     - 47 min, 6.0 GiB
     - 4.9 to 12.2 (mean 7.1)
   * - ``bnv_trk_dram``
     - full
     - 14,141 of 14,141, 0
     - +12.0 / 0
     - +363.5 / 0
     - +24.9 / +2.3
     - 1,815 / 936, 42.7 %
     - 32 min, 5.1 GiB
     - 3.5 to 8.4 (mean 6.5)
   * - ``bnv_trk_pipe``
     - ``ENTRIES`` 8
     - 20,401 of 20,401, 0
     - +184.0 / 0
     - +558.7 / 0
     - +60.4 / +25.1
     - 2,972 / 0, 41.0 %
     - 45 min, 6.9 GiB
     - 3.1 to 8.4 (mean 5.7)
   * - ``bnv_dma_park``
     - ``SLOTS`` 16, ``ENTRIES`` 64
     - 12,148 of 12,148, 0
     - +281.0 / 0
     - +530.9 / 0
     - +47.0 / +17.0
     - 1,747 / 468, 41.9 %
     - 33 min, 4.5 GiB
     - 1.2 to 20.2 (mean 9.5)
   * - ``bnv_cpl_engine``
     - ``QUEUES`` 9, ``VECTORS`` 9
     - 27,822 of 27,822, 0
     - +138.9 / 0
     - +442.0 / 0
     - +41.9 / +26.9
     - 4,058 / 0, 41.0 %
     - 64 min on two cores, 9.0 GiB
     - 3.6 to 20.9 (mean 9.6)
   * - ``bnv_sq_arb``
     - ``QUEUES`` 9, ``TAGS`` 256, ``ENTRIES`` 8
     - 27,481 of 27,481, 0
     - +119.8 / 0
     - +437.3 / 0
     - +43.8 / +27.8
     - 3,983 / 0, 41.9 %
     - 80 min (paused for 21 min), 9.4 GiB
     - 0.0 to 20.6 (mean 10.0)
   * - ``bnv_walker``
     - ``LANES`` 1, ``TAGS`` 256, ``EXT_DEPTH`` 4, ``UNIT_DEPTH`` 2
     - 29,454 of 29,454, 0
     - +43.2 / 0
     - +439.3 / 0
     - +76.7 / +17.2
     - 3,980 / 3,745, 41.6 %
     - 84 min on two cores, 10.6 GiB
     - 2.4 to 21.3 (mean 9.0)
   * - ``bnv_be_rd_path``
     - ``SLOTS`` 16, ``PI_EN`` 1
     - 19,744 of 19,744, 0
     - +56.2 / 0
     - +390.7 / 0
     - +14.6 / +1.5
     - 2,901 / 468, 42.1 %
     - 119 min on two cores, 6.8 GiB
     - 7.3 to 29.0 (mean 15.7)
   * - ``bnv_be_wr_path``
     - ``SLOTS`` 16, ``PI_EN`` 1
     - 18,119 of 18,119, 0
     - +294.3 / 0
     - +556.5 / 0
     - +47.9 / +1.2
     - 2,663 / 468, 42.1 %
     - 61 min on two cores, 6.3 GiB
     - 1.9 to 16.3 (mean 10.7)
   * - ``bnv_sched_lookahead``
     - ``DEPTH`` 16, ``PI_EN`` 1
     - 4,882 of 4,882, 0
     - +167.1 / 0
     - +439.0 / 0
     - +38.2 / +6.5
     - 589 / 702, 42.5 %
     - 25 min on two cores, 5.4 GiB
     - 6.8 to 20.4 (mean 13.9)
   * - ``bnv_sched_ctl``
     - ``QUEUES`` 9, ``CONTEXTS`` 32
     - 10,483 of 10,483, 0
     - +125.2 / 0
     - +423.7 / 0
     - +41.3 / +11.3
     - 1,352 / 1,405, 42.1 %
     - 21 min on two cores, 4.2 GiB
     - 0.0 to 4.2 (mean 2.4)

The exception path's clock-tree step found hold violations at 37
endpoints, all on write data pins of the watchdog's start-time macro
(``u_wdog.u_start_ram``, worst -12.1 ps), and repaired them with 37
buffers (+0.1 % area). With the earlier constraints, which took the port
delays from the ``clk`` port, the same step had found 1,973 failing
endpoints and added 1,452 buffers. Its detailed route needed six passes
(2,818, 166, 69, 1, 1 and 0 violations). The completion engine's clock tree
has 329 buffers, its repair after the clock tree found no hold violation,
and its detailed route needed five passes (5,456, 444, 212, 4 and 0). The
walker's hold repair after the clock tree found 471 failing endpoints and
added 835 buffers, and its detailed route needed seven passes (7,770, 882,
555, 8, 3, 3 and 0). The SQ arbiter's clock tree has 316 buffers, its repair found no
violation either, and its detailed route needed seven passes (5,665, 506,
191, 4, 1, 1 and 0).

Cell area counts every standard cell except fill, so it includes the tap
cells, the clock buffers and the buffers added by repair (12,634 cells in
``bnv_pi_rd``, 12,553 in ``bnv_pi_wr``, 18,880 in ``bnv_regs``, 14,069 in
``bnv_exc``, 28,967 in ``bnv_cpl_engine``, 28,596 in ``bnv_sq_arb``, 29,998
in ``bnv_walker`` and 5,014 in ``bnv_sched_lookahead``).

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

Not laid out
~~~~~~~~~~~~

These units and parts have no final layout yet. Each one makes ``make pnr``
fail by name.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at the layout size
     - State
   * - ``bnv_data_buf``
     - 17,112
     - Failed twice in the global route with congestion (``GRT-0116``): at
       40 % core utilization in 63 regions along the nets of the read and
       write ports at the core edge, and at 25 % with a total overflow of
       83 while 13 % of the routing resources were used. Later layouts at
       25 % with a 10 um macro halo (``BNV_MACRO_HALO_bnv_data_buf``)
       passed the global route with no overflow. The last one was stopped
       in its detailed route at 40 % of the first pass, with 4,008
       violations and 21.7 GiB of memory, to leave memory for the other
       runs.
   * - ``bnv_cmd_table``
     - 32,075
     - Failed twice in the global route with congestion (``GRT-0116``): at
       40 % core utilization with a total overflow of 10, and at 30 % with
       2,409. On an earlier tree, whose command table had the 8-bit
       namespace count, the 40 % layout passed the global route and was
       stopped in its detailed route for memory.
   * - ``bnv_be_sched``
     - 39,940
     - The rest of the scheduler, laid out at ``PI_EN`` 0 because with the
       protection engine it comes to 61,257 cells. Its detailed route on an
       earlier tree (two threads, 13.6 GiB) left 11,684 violations after
       its first pass and was stopped in its second for memory. Not run
       on this tree, whose scheduler RTL changed. Its splitter
       (``bnv_sched_ctl``) passes alone (`Layout results`_).
   * - ``bnv_dma_rd``, ``bnv_dma_place``
     - 23,167 and 34,129
     - Stopped for memory on an earlier tree, the read engine in the
       timing repair after its global route and the placement engine in
       its detailed route. The read engine had +99.5 ps of setup slack
       after the clock tree, and after the global route -365.5 ps at first
       and -279.6 ps when it was stopped, on write data pins of the macros
       of its landing RAM (``u_land.u_ram``) and list reorder RAM
       (``u_list_rob.u_ram``).
   * - ``bnv_dma_wr``
     - 37,588 as a part of the engine's netlist
     - Not started within the time.
   * - 14 of the tracker's 16 parts
     - 37,259 at most (see `Layout sizes`_)
     - Not started. The parts were synthesized only. ``bnv_trk_dram`` and
       ``bnv_trk_pipe`` pass (`Layout results`_).

The scheduler's command splitter and contexts (``bnv_sched_ctl``, 8,876
cells after synthesis, with ``bnv_sched_cam`` and ``bnv_sched_count``) are
also laid out alone, because the rest of the scheduler has no layout yet.
The splitter passes with a 20 ps hold margin for the repair after the
clock tree (``BNV_HOLD_MARGIN_bnv_sched_ctl``). Its first layout, without
it, routed with no DRC violation and +126.8 ps of WC setup slack but failed
hold at BC by 6.0 ps (TNS -10.0 ps) on the address pins of its info and end
RAMs (``u_count.u_info_ram``, ``u_count.u_end_ram``), driven straight from
the free context and pointer flops.

The DMA engine's park passes with a 20 ps hold margin for the repair after
the clock tree (``BNV_HOLD_MARGIN_bnv_dma_park``). Its first layout, without
it, routed with no DRC violation and positive setup slack but failed hold
at BC by 3.1 ps (TNS -30.8 ps) on ten pins of its entry macro
(``u_store``) driven by the pointer flops (``ptr_r``). The passing layout
ran beside CI with the load up to 20.2, so its figures are to be confirmed
on a quiet machine.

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
with a load of about 7 (about 23 for the DMA engine). Every unit leaves
reset with its control outputs known. The second column counts the outputs that were unknown before the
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
     - 175,975, 27,754
     - 15, 9
     - passed
     - 7.5
   * - ``bnv_alloc_tracker``
     - 612,142, 57,894
     - 15, 11
     - passed
     - 3.8

The netlists of the command table, scheduler and tracker were synthesized
by ``make synth`` from newer RTL of those units than this tree's. The DMA
engine failed this check before its FIFOs reset their control fields. In
``u_wr``, the count of the two-entry W beat FIFO ``u_wbeat`` was reset to 0,
but in the first cycle after reset its next value came out unknown: the
netlist computed the pop from the head entry's ``nobeat`` and ``evt`` fields,
which were never reset, in gates where the zero count is not a controlling
input, although the pop is 0 for every value of them. The count then made
``o_host_wvalid`` unknown, and through the pop into the sent-event FIFO
``u_sent`` also ``o_sent_valid`` a cycle later. ``bnv_fifo`` now resets the
low ``CTRL_W`` bits of every entry. The engine keeps the fields of its
FIFOs and queues that steer a valid, a pop or a count there or in other
reset flops: the W beat flags, the placement's write-queue marker, the list
read order, the park's cancel and ready slots, the write queue's command
flags, the registered R beat's ID, error and last bits, the fetch buffer's
tags and beat counts and the merge stage's operation. Data of a pipeline
stage that only counts together with the stage's reset valid (for example
the merge stage's byte mask or a tag's kind read from ``u_tag_info``) stays
unreset. The DMA row above is the netlist of that RTL, synthesized with
``BNV_SYNTH_BLOCKS=bnv_host_dma make synth`` in 22 minutes at a load of
about 23.

``make gls`` of the whole design, with the earlier DMA netlist, these
netlists and that of the top (1,781,011 cells and 223,568 flops in all),
compiled in Icarus in 409 s with a peak of 17.3 GB in the compiler. Both tests failed in the first
cycle after reset on ``host_axi_wvalid``, the DMA engine's ``o_host_wvalid``
above, and the host memory model then stopped on the unknown value. The
other 30 control outputs were known at that point. Clocked idle with every
input at 0, outside the tests, the same build ran 2.4 cycles a second in
6.3 GB, so ``IdleReadWriteTest`` (1,655 cycles on the RTL) would take about
12 minutes of simulation once the reset check passes. With
``BNV_GLS_RTL=1 make gls`` both tests pass on the RTL, and
``IdleReadWriteTest`` takes 1,655 cycles.
