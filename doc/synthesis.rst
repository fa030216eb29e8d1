Synthesis and timing
====================

The design is synthesized for ASAP7 with the stock OpenROAD flow scripts and
timed with OpenSTA against one 575 MHz clock (1.739 ns) at the slow (WC) and
fast (BC) corners. Memories over 4,096 bits are mapped onto the platform's
SRAM and register-file macros inside the two RAM wrappers, and everything else
is standard cells.

Running the flow
----------------

You need Yosys, OpenROAD and OpenSTA on the path and ``FLOW_HOME`` pointing at
the ``flow`` folder of OpenROAD-flow-scripts. Both targets work in ``build/``
and use at most four cores (fewer with ``BNV_SYNTH_CORES``).

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
   * - ``make synth``
     - Simulates the macro-mapped RAM wrappers against a reference array,
       synthesizes the full-size default build of ``bnv_top``, and times the
       netlist at both corners. Reports go to ``build/syn/``.
   * - ``make pnr``
     - Runs one unit through the whole flow to a routed layout and checks it
       for routing DRC violations and negative slack at both corners. Reports
       go to ``build/pnr/``.
   * - ``BNV_TOP=<module>``
     - Selects the top module for either target (``bnv_top`` for ``synth``,
       ``bnv_exc`` for ``pnr`` by default).
   * - ``BNV_STA_ONLY=1 make synth``
     - Times the netlist of an earlier run again, for example after a
       change to ``syn/sta.tcl`` or the constraints.

One configuration (``syn/config.mk``) and one constraint file
(``syn/bnv_top.sdc``) serve every top module. The configuration reads the
RTL through ``rtl/bnv_top.f`` with the slang front end, defines
``BNV_ASAP7_MACROS`` and lists the macro views. Yosys runs with ``-noabc``
(so adders are not turned into ripple chains) and with ``-noshare``, because
the SAT-based operator sharing ran for over 25 minutes on the full design
without finishing. Skipping it costs some area and no timing.

The files in ``build/syn/`` are:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``<top>_stat.txt``
     - Yosys cell count and area by cell type
   * - ``<top>_macros.txt``
     - Memory macros in the netlist
   * - ``<top>_slack.txt``
     - Worst setup and hold slack and total negative setup slack per corner
   * - ``<top>_setup_wc.txt``, ``<top>_setup_bc.txt``, ``<top>_hold_bc.txt``,
       ``<top>_hold_wc.txt``
     - The 20 worst paths, one per endpoint, with their slack, logic levels
       (gates between the launching flop or port and the endpoint) and
       start and end units
   * - ``<top>_setup_wc_units.txt``
     - Failing setup endpoints at WC (up to 10,000) counted by the pair of
       units that their worst path joins, with the worst slack of each pair
   * - ``<top>_path_*.rpt``
     - The worst path of each kind in full
   * - ``ram_check.txt``
     - Result of the RAM wrapper check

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

Memory macros
-------------

``bnv_ram_sp`` and ``bnv_ram_1r1w`` keep their ports and behaviour in every
build. Without ``BNV_ASAP7_MACROS`` they are flop arrays for simulation. With
it, an array of at most 4,096 bits stays in flops, and a larger one is tiled
onto macros as follows:

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macro
     - Tiling
   * - ``bnv_ram_sp``
     - ``fakeram7_256x256`` (one port, no write mask)
     - 256 rows by 256 bits per tile
   * - ``bnv_ram_1r1w``
     - ``fakeregfile_128x64``, or ``fakeregfile_64x64`` when the depth is at
       most 64
     - 128 (or 64) rows by 64 bits per tile, write mask tied high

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
and collisions into eleven wrapper shapes (single tile, many tiles, spare rows
in flops, spare tile, flops only) and compares every read with a reference
array.

RAM instances
~~~~~~~~~~~~~

The instances were listed from the elaborated design (Yosys ``read_slang``
with both wrappers as black boxes) and the macro counts were confirmed in the
netlist of ``make synth``.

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
   * - ``u_alloc_tracker.u_cache.u_lines``
     - sp
     - 256 x 256
     - 1 ``fakeram7_256x256``
   * - ``u_walker.u_ctx_ram``
     - 1r1w
     - 4096 x 315
     - 160 ``fakeregfile_128x64``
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
     - 8 ``fakeregfile_128x64``, by the tiling rule above. No ``make synth``
       netlist has confirmed it yet.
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
     - flops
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

In total the design uses 66 ``fakeram7_256x256`` and 346
``fakeregfile_128x64``.

Flop arrays over 4,096 bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flow stops when Yosys infers a memory over 4,096 bits outside the
wrappers. The tracker's table bounds and cache tags and the key table's
valid bits used to be inferred that way and are now written so that they
are not, and the third full-design run below passed that check with the
default limit. The unit results below were measured before that change,
with the limit raised for those runs only (``SYNTH_MEMORY_MAX_BITS=9472``).

Results
-------

The full design has no figure yet. Its run,
``SYNTH_MEMORY_MAX_BITS=9472 make synth`` on four cores, was made on the
tree before the tracker cache, data buffer, walker, DMA and command-path
changes. Yosys reached ABC technology mapping after about 62 minutes with
5.3 GiB resident, and ABC was still mapping more than 100 minutes later,
when the run was given up.

A third run of the full design, on the final RTL of this tree, used plain
``make synth`` with ``ABC_AREA=1`` (the flow's shorter area script for ABC)
and four cores, beside several simulations on the same eight-core machine.
It passed the flow's memory check without raising the limit, so no register
array outside the wrappers is over 4,096 bits any more. Yosys reached ABC
technology mapping after about 100 minutes with 6.8 GiB resident, and ABC
was still mapping after 86 minutes of CPU time (about 115 minutes of wall
time), when the run was stopped. An earlier try with
``SYNTH_HIERARCHICAL=1`` was stopped after 12 minutes in the SAT-based
resource sharing, which the hierarchical path of the flow runs even when
``-noshare`` is given.

Because of that, the units were synthesized one at a time from the same
configuration and constraint file, each with
``SYNTH_MEMORY_MAX_BITS=9472 BNV_SYNTH_CORES=2 BNV_TOP=<unit> make synth``
under ``timeout 1800``, so a unit that was still running after 30 minutes
was stopped. The machine had eight cores shared with other jobs and a load
average of 19 to 31 throughout, so the run times below are several times
what an idle machine needs. A unit's ports are timed with the same input and
output delays as the top-level ports, which is pessimistic for ports that
face another unit through a register. The units other than the data buffer were
run on the RTL before the Abort, SQ deletion and dispatch queue changes of
the command table, arbiter and completion engine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Outcome
   * - ``bnv_cpl_engine``
     - Stopped at 30 minutes, after 26 minutes in ABC technology mapping
   * - ``bnv_cmd_table``
     - Stopped at 30 minutes, after 20 minutes in ABC technology mapping
   * - ``bnv_pi_wr``
     - Finished in 6.6 minutes (5.1 in Yosys)
   * - ``bnv_pi_rd``
     - Finished in 6.8 minutes (5.5 in Yosys)
   * - ``bnv_sq_arb``
     - Stopped at 30 minutes, after 25 minutes in ABC technology mapping
   * - ``bnv_regs``
     - Finished in 5.0 minutes in Yosys. The timing step was repeated with
       the same netlist because the script was edited while it ran.
   * - ``bnv_data_buf``
     - Finished on the staggered-bank buffer of this tree, with two cores
       (``BNV_TOP=bnv_data_buf BNV_SYNTH_CORES=2 syn/synth.sh``)
   * - ``bnv_host_dma``, ``bnv_be_sched``, ``bnv_walker``,
       ``bnv_alloc_tracker``
     - Not run, for lack of time after the runs above

The units that finished are listed below. Setup slack is at WC, hold slack
at BC and WC, and all figures are in ps. TNS is the total negative setup
slack at WC.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um\ :sup:`2`)
     - Macros
     - WC setup WNS / TNS
     - BC setup WNS
     - Hold WNS, BC / WC
     - Run time, peak memory
   * - ``bnv_pi_wr``
     - 11,648
     - 2,093
     - 1,710 (763 in flops)
     - none
     - +517.4 / 0
     - +862.3
     - +25.4 / +59.6
     - 5.1 min, 0.3 GiB
   * - ``bnv_pi_rd``
     - 11,905
     - 2,093
     - 1,743 (763 in flops)
     - none
     - +507.7 / 0
     - +859.1
     - +25.5 / +62.5
     - 5.5 min, 0.3 GiB
   * - ``bnv_regs``
     - 17,273
     - 3,247
     - 2,417 (1,180 in flops)
     - none
     - +566.2 / 0
     - +620.1
     - +13.2 / +48.2
     - 5.0 min, 0.3 GiB

The data buffer, run later on its new bank mapping, has 107,541 cells and
65 ``fakeram7_256x256`` macros. Its worst setup slack is +36.5 ps at WC
(``i_hrd`` to ``o_hrd_ready``) and +367 ps at BC, and its worst hold slack
is +13.6 ps at BC and +22.6 ps at WC. Its flop count and area were not
recorded. ``doc/interface/buf.rst`` lists its worst paths by kind.

No unit that finished has a failing setup or hold path, so no timing fix
was made in ``rtl/pi`` or ``rtl/common``, and the design has no timing
exception beyond the reset input. The units that did not finish may still
have failing paths, for example through the tile select after a RAM macro. The 20 worst setup paths at WC of each
unit are in ``build/syn/<unit>_setup_wc.txt``. They are summarized below by
the units (first instance name below the top) that they join:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup paths at WC
     - Worst hold paths at BC
   * - ``bnv_pi_wr``
     - Input ``i_ctx`` to ``u_core.unit_r``, 11 to 13 levels, +517.4 to
       +608.2 ps
     - ``u_core`` FIFO flops driving ``o_res`` directly, 1 level, +25.4 ps
   * - ``bnv_pi_rd``
     - Input ``i_ctx`` to ``u_core.unit_r``, 10 to 13 levels, +507.7 to
       +628.2 ps
     - ``u_core`` FIFO flops driving ``o_beat`` directly, 1 level, +25.5 ps
   * - ``bnv_regs``
     - Combinational path from input ``i_fw_wvalid`` to output
       ``o_fw_arready``, 3 levels, +566.2 ps, then input ``i_fw_araddr``
       to the ``u_fw`` read data register, 8 to 10 levels, +789.5 ps and
       more
     - Configuration write flops driving ``o_cfg_wr`` directly, +13.2 ps

The exception path alone was measured earlier with
``BNV_TOP=bnv_exc make synth``, with operator sharing still enabled, and
was not run again:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Standard cells
     - 34,869
   * - Area
     - 4,731 um\ :sup:`2` (2,268 um\ :sup:`2` in flops)
   * - Memory macros
     - none
   * - Worst setup slack, WC and BC
     - +712.7 ps and +967.0 ps
   * - Worst hold slack, BC and WC
     - +13.2 ps and +53.0 ps
   * - Synthesis run time and peak memory
     - 1.5 min, 0.4 GiB

Its worst setup path runs from the ``i_evt`` input into the event counters,
and its worst hold paths are the configuration read data flops driving
``o_cfg_rd_data`` directly.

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
     - 34,869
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
     - 145,727
     - Synthesized only. It is too large for one layout run on a 24 GiB
       machine (its three register-file macros are placed by the flow).
   * - Other units
     - not measured
     - Not run

The flow keeps finished steps, so running ``BNV_TOP=bnv_exc make pnr`` again
resumes at detailed routing as long as the RTL has not changed since.
