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
     - Lays out one unit (``bnv_exc`` by default) and checks it, see
       `Layout`_.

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
     - 4096 x 315
     - 160 ``fakeregfile_128x64``
   * - ``u_walker.u_block_ram``
     - 1r1w
     - 128 x 256
     - 4 ``fakeregfile_128x64``
   * - ``u_cmd_table.u_cpl.u_context``
     - 1r1w
     - 4096 x 107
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
   * - ``u_cpl_engine.u_cq_state.u_base_hi``
     - 1r1w
     - 129 x 32
     - 1 ``fakeregfile_128x64`` and 1 row in flops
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
   * - ``u_alloc_tracker.u_cache.u_park.u_ops``
     - 1r1w
     - 32 x 117
     - flops
   * - ``u_sq_arb.u_info``
     - 1r1w
     - 129 x 24
     - flops
   * - ``u_cpl_engine.u_cq_state.u_base_lo``
     - 1r1w
     - 129 x 20
     - flops
   * - ``u_sq_arb.u_base_lo``
     - 1r1w
     - 129 x 20
     - flops
   * - ``u_cpl_engine.u_cqe_build.u_sqhead``
     - 1r1w
     - 129 x 16
     - flops


Results
-------

The runs below were made on the RTL of this tree with the flow above, two
runs at a time with two cores each, on an eight-core machine shared with
other builds and simulations. Load is the one-minute load average, sampled
with ``uptime`` once a minute during each run, and the machine was
overloaded for most of them. Setup slack is at WC, hold slack at BC and WC,
and all slacks are in ps. TNS is the total negative setup slack at WC.
Cells, flops and area are those of the unit alone, without the units below
it, and the flops do not include macros.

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
   * - ``bnv_cpl_engine`` (before the ready fix)
     - 118,041
     - 16,777
     - 16,304
     - 4 ``fakeregfile_128x64``
     - -258.6 / -53,149.1
     - -10.0 / -10.0
     - 21.0 min, 0.34 GiB
     - 4 to 15 (mean 9)
   * - ``bnv_exc``
     - 13,499
     - 2,315
     - 2,122
     - 1 ``fakeregfile_128x64``
     - +730.3 / 0
     - -11.9 / -10.0
     - 2.2 min, 0.17 GiB
     - 8 to 15 (mean 13)
   * - ``bnv_regs``
     - 17,513
     - 3,249
     - 2,447
     - none
     - +565.5 / 0
     - +13.2 / +48.2
     - 2.3 min, 0.17 GiB
     - 14 to 15 (mean 14)
   * - ``bnv_pi_rd``
     - 11,712
     - 2,093
     - 1,717
     - none
     - +501.7 / 0
     - +25.4 / +51.6
     - 2.2 min, 0.17 GiB
     - 14 to 16 (mean 15)
   * - ``bnv_pi_wr``
     - 11,595
     - 2,093
     - 1,702
     - none
     - +485.2 / 0
     - +25.5 / +51.6
     - 2.0 min, 0.17 GiB
     - 13 to 15 (mean 14)
   * - ``bnv_data_buf``
     - 108,907
     - 3,143
     - 191,062
     - 65 ``fakeram7_256x256``
     - +176.7 / 0
     - +13.6 / +22.6
     - 9.9 min, 0.51 GiB
     - 4 to 7 (mean 5)
   * - ``bnv_walker`` (flat)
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
     - stopped by hand at 19.8 min, 0.17 GiB
     - 4 to 11 (mean 6)
   * - ``bnv_sq_arb`` (registered fetch return)
     - 167,351
     - 25,124
     - 22,459
     - 1 ``fakeregfile_128x64``
     - 103.7 / 0.0
     - -10.0 / -10.0
     - 13.5 min, 0.6 GiB
     - 4.7 to 13.0 (mean 9.0)
   * - ``bnv_host_dma`` (flat)
     - no result
     -
     -
     -
     -
     -
     - stopped at the 35 min limit, in ABC
     - 8 to 29 (mean 20)
   * - ``bnv_be_sched`` (flat, with the protection engine)
     - no result
     -
     -
     -
     -
     -
     - stopped at the 35 min limit, before ABC, 3.3 GB
     - 10 to 24 (mean 17)
   * - ``bnv_alloc_tracker`` (flat)
     - no result
     -
     -
     -
     -
     -
     - stopped at the 35 min limit, in ABC
     - 10 to 24 (mean 17)

``bnv_walker`` and the three units stopped at 35 minutes were run flat
(without kept submodules) by the earlier single-unit script on the same RTL,
under a 35-minute limit. The walker's figures come from its netlist, timed
again by ``make synth``. ``bnv_cmd_table`` was stopped by hand to free a
run for the completion engine. It had spent 14 minutes in ABC on
``bnv_cmd_queue`` (112,466 gates into ABC), after ``bnv_cmd_abort`` and
``bnv_cmd_cpl`` had been mapped.

Top level
~~~~~~~~~

The top was linked from its own netlist (316 glue cells) and the
netlists of the walker, the data buffer, the exception path and the register file. The command table, SQ arbiter, DMA engine,
scheduler (with the protection engine) and tracker have no netlist yet, so
they are black boxes and no path into, out of or inside them is timed. The
figures below are therefore a lower bound on the work left, not a sign-off.

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup WNS
     - Setup TNS
     - Hold WNS
   * - WC
     - -1,531.4
     - -3,433,936.0
     - +37.9
   * - BC
     - +298.6
     - 0
     - -11.9

Failing setup endpoints at WC: 2,927 in ``u_walker``. Failing hold endpoints at BC: 39 in ``u_exc``. The 20 worst setup paths at WC, one per bus and pair of cells,
are:

.. list-table::
   :header-rows: 1

   * - Slack
     - Levels
     - Fanout
     - Units
     - Startpoint to endpoint
   * - -1,531.4
     - 15
     - 160
     - ``u_walker``
     - ``u_walker/g_lane[6].u_lane.u_xfer_fifo.o_count[0]`` to ``u_walker/u_ctx_ram`` (macro pin)
   * - -1,043.5
     - 23
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[30]`` to ``u_walker/g_lane[5].u_lane.u_xfer_fifo.mem_r[3][0]``
   * - -990.1
     - 21
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[30]`` to ``u_walker/u_order_fifo.mem_r[25][0]``
   * - -978.5
     - 21
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[30]`` to ``u_walker/u_order_fifo.o_count[4]``
   * - -978.4
     - 21
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[30]`` to ``u_walker/g_lane[1].u_lane.u_xfer_fifo.wr_ptr_r[1]``
   * - -977.5
     - 21
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[30]`` to ``u_walker/g_lane[7].u_lane.u_xfer_fifo.o_count[1]``
   * - -950.9
     - 20
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[30]`` to ``u_walker/u_order_fifo.wr_ptr_r[5]``
   * - -830.0
     - 17
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[30]`` to ``u_walker/disp_r[2]``
   * - -814.1
     - 13
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[30]`` to ``u_walker/u_ctx_ram`` (macro pin)
   * - -735.8
     - 15
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[34]`` to ``u_walker/lane_tag_r[0][10]``
   * - -699.4
     - 15
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[34]`` to ``u_walker/lane_valid_r[7]``
   * - -622.0
     - 13
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[34]`` to ``u_walker/disp_lane_r[0]``
   * - -614.7
     - 13
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[34]`` to ``u_walker/u_ctx_ram.g_macro.rtile_r[4]``
   * - -225.4
     - 3
     - 164
     - ``u_walker``
     - ``u_walker/xfer_r[28]`` to ``u_walker/xfer_r[28]``
   * - +167.2
     - 28
     - 10
     - ``u_walker``
     - ``u_walker/u_seg.addr_r[3]`` to ``u_walker/u_seg.block_pos_r[3]``
   * - +170.6
     - 28
     - 10
     - ``u_walker``
     - ``u_walker/u_seg.addr_r[3]`` to ``u_walker/u_seg.block_r[1]``
   * - +190.9
     - 26
     - 9
     - ``u_walker``
     - ``u_walker/g_lane[2].u_lane.u_resolve.next_r[6]`` to ``u_walker/g_lane[2].u_lane.u_resolve.next_r[63]``
   * - +194.0
     - 28
     - 10
     - ``u_walker``
     - ``u_walker/u_seg.addr_r[3]`` to ``u_walker/u_seg.addr_r[47]``
   * - +203.8
     - 26
     - 9
     - ``u_walker``
     - ``u_walker/g_lane[2].u_lane.o_state[253]`` to ``u_walker/g_lane[2].u_lane.desc_addr_nxt_r[63]``
   * - +204.1
     - 26
     - 9
     - ``u_walker``
     - ``u_walker/g_lane[5].u_lane.u_resolve.take_r[1]`` to ``u_walker/g_lane[5].u_lane.u_resolve.desc_r[63]``

Structures
----------

ABC maps a unit's logic in one piece unless its submodules are kept, and
the speed script makes five delay-driven passes over it. Every unit that
did not finish has a module of more than 100,000 gates. Size alone does not
decide it, because the data buffer's bank module, mostly wide AND-OR
steering, mapped in a few minutes, while the per-queue and per-tag state of
the command table and the arbiter did not:

.. list-table::
   :header-rows: 1

   * - Unit
     - Gates into ABC in one module
     - Outcome
   * - ``bnv_alloc_tracker`` (flat)
     - 770,156
     - Still in ABC at 35 minutes
   * - ``bnv_walker`` (flat)
     - 206,152
     - Finished in 30.7 minutes, 84 % of it in ABC
   * - ``bnv_data_buf`` (kept ``bnv_buf_banks``)
     - 162,233
     - Finished in 9.9 minutes
   * - ``bnv_host_dma`` (flat)
     - 124,864
     - Still in ABC at 35 minutes
   * - ``bnv_cmd_table`` (kept ``bnv_cmd_queue``)
     - 112,466
     - Stopped by hand after 14 minutes in ABC
   * - ``bnv_sq_arb`` (own module, submodules kept)
     - 103,003
     - Still in ABC on it when the first runs were stopped. With the registered fetch return the whole run finished in 13.5 minutes
   * - ``bnv_be_sched`` (flat)
     - not reached
     - Still in Yosys coarse optimization at 35 minutes, 3.3 GB resident
   * - ``bnv_cq_state`` (kept, in ``bnv_cpl_engine``)
     - 42,234
     - Mapped in about 9 minutes, the coalescing block before it in about 6

The largest structures of each unit that finished are listed below, with
the cells of each kept submodule and the flops of the largest register
arrays (all lanes, rows or entries together), from ``structures.txt``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Largest structures
   * - ``bnv_cpl_engine``
     - ``bnv_cq_state`` 77,265 cells, ``bnv_coalesce`` 17,197, ``bnv_cqe_build`` 12,626, ``bnv_msix_table`` 6,217, the rest 4,736. Base address low bits (``u_base_lo``, a RAM below the macro size) 2,580 flops, SIZE and tail 2,064 each, SQ heads (``u_sqhead``) 2,064, coalescing stamps 1,419 and counts 1,032, IV and the SQ-to-CQ map 1,032 each
   * - ``bnv_exc``
     - ``bnv_exc_errlog`` 10,269 cells (its record array 1,856 flops),
       ``bnv_exc_wdog`` 1,971 cells, the rest 1,259 cells
   * - ``bnv_data_buf``
     - ``bnv_buf_banks`` 94,748 cells (the port steering of 65 banks, and
       1,024 flops of read data), ``bnv_buf_alloc`` 5,406 cells, the rest
       8,753 cells (1,024 flops of fill data)
   * - ``bnv_regs``
     - ``bnv_regs_fw`` 14,171 cells (the mailbox SQ FIFO, 2,048 flops),
       ``bnv_regs_bar0`` 2,893 cells, ``bnv_ctrl_fsm`` 237 cells
   * - ``bnv_pi_rd``, ``bnv_pi_wr``
     - 11,712 and 11,595 cells, not split. The output FIFO (538 flops),
       the unit context (480) and two beat registers (269 each) of
       ``u_core``
   * - ``bnv_walker``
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

With its four blocks kept, the engine now maps in about 20 minutes, and
``bnv_cq_state`` is still its largest block. The next steps, in order of
the cells they remove, are:

- the tail and phase into a RAM read in the lookup stage together with the
  base address, with a bypass from the advance of the entry ahead, which
  removes three 129-way read muxes of 16 bits;
- SIZE, IV and IEN into one RAM word read in the lookup stage, with a copy
  of SIZE in the pointer word for the doorbell and reservation paths;
- the two base address RAMs merged into one macro, and the SQ-to-CQ map
  read in the stage before the lookup, as the SQ head already is;
- the coalescing count and timer stamp of each vector into a RAM read by
  the timer sweep, with the entry path updating it through a bypass.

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
       chain to ``u_cq_state.tail_r``, the base RAM read and
       ``o_cpl_ready``, 32 levels
     - -258.6 setup (346 endpoints)
     - Fixed in the RTL. A CQE now waits on the registered valid of the
       message stage instead of the message's own valid, so the ports no
       longer reach the CQ state. ``CqFullMsixTest``, ``CoalesceTest``, ``CoalesceTimeTest``, ``ReadWriteTest``, ``DoorbellTest``, ``HostWriteErrorTest``, ``ErrorCompletionTest`` and ``HostErrorTest`` pass with it. The engine has not been synthesized again since.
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
       (``u_cq_state.u_base_hi``, ``u_msix_table.u_table``,
       ``u_wdog.u_start_ram``, ``u_block_ram``, the arbiter's
       ``u_base_hi`` from ``i_cfg_wr``), 0 levels
     - -8.6 to -11.9 hold at BC
     - Not an RTL path. The macro views ask for 50 ps of hold, more than a
       flop's clock-to-output at BC (48 ps) less the 10 ps of hold
       uncertainty. The flow's hold repair after clock tree synthesis adds
       the delay, and ``make pnr`` checks the hold slack after it.
   * - ``bnv_walker``
     - ``g_lane[*].u_lane.u_xfer_fifo.o_count`` to the write address of all
       160 macros of ``u_ctx_ram``, 15 levels, one net with 160 loads
     - -1,531.4 setup (1,120 endpoints)
     - Proposed: register the lane pick and the context write (address,
       enable, data) for one cycle before the RAM, with a bypass for a read
       of the same tag in the next cycle. The placement repair then only
       has to buffer a net from a flop.
   * - ``bnv_walker``
     - ``xfer_r`` through the lane decode to every lane's
       ``u_xfer_fifo``, ``u_order_fifo`` and the dispatch registers, 13 to
       23 levels, 164 loads
     - -1,043.5 setup (1,807 endpoints)
     - Proposed: register the one-hot lane select of a transfer, so that
       the push into the lane FIFOs starts from a flop one cycle later.

High-fanout nets are not buffered before placement, so the slack of a path
through one (a RAM address to 160 macros, for example) improves once the
placement repair has built its buffer tree. The logic depth of the two
walker paths (15 and 23 levels) is too much for 1.739 ns even so.

Layout
------

The full design is far past 40,000 cells, so the release layout is run unit by
unit with ``BNV_TOP=<unit> make pnr``. The units have no size parameters of
their own, so a unit is laid out at full size. ``make pnr`` runs the flow to
the final layout at 40 % core utilization and then checks the detailed-route
DRC count and the worst setup and hold slack at both corners with extracted
parasitics. It fails unless all three are clean. Expect about an hour and
8 GB of memory for 35,000 cells.

The layout state of each unit is:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - State
   * - ``bnv_exc``
     - 34,869 (13,499 since the watchdog RAM became a macro)
     - Placed, clock tree built and globally routed, twice. In the first
       run, after global routing the worst setup slack at WC was +275.7 ps,
       with no setup or hold violation at either corner and no slew,
       capacitance or fanout violation, and detailed routing was stopped by
       the host running out of memory at 40 %. The second run, on the RTL
       with the posted-write record, ran beside a full-design synthesis and
       several simulations. Global routing ended with +263 ps of setup
       slack at WC, and the detailed router was killed by the kernel's
       out-of-memory handler at 11 GB resident, 10 % into its first
       optimization pass with 8,512 violations still open. DRC and final
       slack were not measured in either run.
   * - ``bnv_cpl_engine``
     - 118,041
     - Synthesized only. It is too large for one layout run on a 24 GiB
       machine.
   * - Other units
     - not measured
     - Not run

The flow keeps finished steps, so running ``BNV_TOP=bnv_exc make pnr`` again
resumes at detailed routing as long as the RTL has not changed since.
