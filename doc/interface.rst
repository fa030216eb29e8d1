Interface specification
=======================

``bnv_top`` is the whole command and data path. It runs on one clock
(``clk``, 575 MHz) and one synchronous active-low reset (``rst_n``). This
document gives what you can see at its ports and registers. The unit
sections at the end give each unit's registers and rules in detail.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Effect when cleared
   * - ``PI_EN``
     - 1
     - No protection engine. Metadata passes through unchecked and PRINFO is
       ignored.
   * - ``SGL_EN``
     - 1
     - No SGL support. PSDT other than 00b completes with Invalid Field.
   * - ``WRR_EN``
     - 1
     - Only round robin. CAP.AMS advertises no weighted round robin.

Ports
-----

Every valid/ready stream transfers on a rising edge with valid and ready
both high. A sender holds valid and the payload stable until the transfer.

.. list-table:: Host AXI4 master (to the PCIe controller's bridge)
   :header-rows: 1

   * - Signals
     - Width
     - Use
   * - ``o_host_aw*``, ``o_host_w*``, ``i_host_b*``
     - 64-bit address, 256-bit data, 8-bit ID
     - Posted writes: read data to the host, CQEs, MSI-X messages. Every
       write uses AWID 0, INCR bursts that never cross a 4 KiB boundary,
       AWSIZE 5, and WSTRB for partial beats.
   * - ``o_host_ar*``, ``i_host_r*``
     - 64-bit address, 256-bit data, 8-bit ID
     - SQE fetch, PRP and SGL list fetch, write data and DSM range lists.
       ARID is a read tag (0 to 127). A read is at most 512 bytes, never
       crosses a 4 KiB boundary, and starts 32-byte aligned. Returns may be
       reordered across IDs. RREADY is never held low by the block.

.. list-table:: BAR0 AXI4 slave
   :header-rows: 1

   * - Signals
     - Width
     - Use
   * - ``i_bar_*``, ``o_bar_*``
     - 14-bit address, 64-bit data, 8-bit ID
     - Controller registers, doorbells, MSI-X table and PBA. Bursts are
       handled beat by beat. Responses are OKAY.

.. list-table:: DRAM AXI4 master
   :header-rows: 1

   * - Signals
     - Width
     - Use
   * - ``o_dram_*``, ``i_dram_*``
     - 40-bit address, 256-bit data, 6-bit ID
     - Allocation bitmap lines only (one 256-bit beat per transfer). A
       write answered SLVERR or DECERR is retried a bounded number of times,
       and one given up sets CSTS.CFS (see Allocation tracker, Bitmap DRAM
       errors).

.. list-table:: Firmware port
   :header-rows: 1

   * - Signals
     - Width
     - Use
   * - ``i_fw_*``, ``o_fw_*``
     - 16-bit address, 32-bit data
     - AXI4-Lite slave for configuration tables, mailbox and status
   * - ``o_fw_irq``
     - 1
     - Level interrupt, the OR of the enabled interrupt status bits

.. list-table:: Back-end request stream (``o_be_req_valid``, ``i_be_req_ready``)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``o_be_req_op``
     - 2
     - 0 read, 1 write, 2 flush, 3 deallocate
   * - ``o_be_req_slot``, ``o_be_req_gen``
     - 7, 4
     - Slot and its generation. Not used by a deallocate.
   * - ``o_be_req_ns``
     - 5
     - Namespace index (NSID - 1)
   * - ``o_be_req_glba``
     - 36
     - First global block index (namespace base plus LBA)
   * - ``o_be_req_nblocks``
     - 32
     - Blocks: 1 to 8 for a read or write unit, the range length for a
       deallocate, 0 for a flush
   * - ``o_be_req_lbads4k``, ``o_be_req_meta8``
     - 1, 1
     - 4 KiB blocks, 8 bytes of metadata per block
   * - ``o_be_req_fua``, ``o_be_req_deac``
     - 1, 1
     - Force Unit Access, Write Zeroes with DEAC set

.. list-table:: Back-end data and responses
   :header-rows: 1

   * - Stream
     - Fields
     - Meaning
   * - Write data (``o_be_wdata_*``)
     - data 256, slot, gen, last, poison
     - The beats of one write unit, in media layout (below). ``poison`` on
       the last beat means the unit failed its protection check and the
       back end must discard it.
   * - Read data (``i_be_rdata_*``)
     - data 256, slot, gen, last, nodata 8
     - The beats of one read unit in media layout. ``nodata`` bit ``i``
       (constant over the unit) means the back end holds no data for block
       ``i`` of the unit. The block then reads as deallocated.
   * - Response (``i_be_rsp_*``)
     - slot, gen, status 2
     - One per read, write or flush request: 0 success, 1 media error,
       2 internal error. A read's response follows its last data beat.

A unit of ``n`` blocks is ``n`` times 16 beats (512-byte blocks) or 128
beats (one 4 KiB block) of data. When the namespace has metadata, the data
is followed by the metadata of all ``n`` blocks packed at 8 bytes a block
(``ceil(n/4)`` beats), with block 0 at bytes 0 to 7 of the first metadata
beat. Byte ``j`` of a beat is data bits ``8j+7`` to ``8j``.

.. list-table:: Hint queue (``o_hint_valid``, ``i_hint_ready``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``o_hint_ns``, ``o_hint_slba``, ``o_hint_nlb``
     - Namespace index, starting LBA and processed length of one DSM range
   * - ``o_hint_cattr``
     - The range's context attributes dword as given by the host
   * - ``o_hint_ad``, ``o_hint_idr``, ``o_hint_idw``
     - The command's attributes

.. list-table:: Trace and PCIe configuration inputs
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``o_trace_valid``, ``o_trace_release``, ``o_trace_tag``,
       ``o_trace_slot``
     - One event per cycle at most: a slot grant (release 0) or release
       (release 1) with the command tag and slot
   * - ``i_msix_enable``
     - MSI-X Enable from the PCIe configuration space
   * - ``i_func_mask``
     - MSI-X Function Mask from the PCIe configuration space

Back-end ordering rules
-----------------------

The back end must keep these rules, and the testbench's back-end model does.

1. The request stream is the one order of block contents. For each block,
   writes and deallocates take effect in stream order, and a read returns
   the contents left by every earlier write and deallocate of that block in
   the stream.
2. A deallocate is posted: it has no response and no slot. Once accepted it
   survives a back-end reset.
3. A back-end reset answers no read that it holds. Write and deallocate
   requests that it accepted survive.
4. Responses and read data of different slots may come in any order. The
   block drops a response or read beat whose slot has nothing outstanding
   or whose generation is not the slot's current one, and reports it as an
   event.
5. Write data for a slot may arrive before or after its request. The back
   end pairs them by slot and generation.
6. The back end sends read data and a response only for a request that it
   has accepted. Anything sent earlier for the same slot and generation may
   be taken or dropped.
7. A ``BE_FLUSH`` carries NSID - 1 of its command, and 0 for NSID FFFFFFFFh
   and for the shutdown's drain flush. The back end commits every write
   that it accepted before the flush, of every namespace.

Resets
------

A hard reset (``rst_n`` low) returns every register to its reset value and
loses every command, the pending-deallocate table, the bitmap cache and the
top bitmap level. It must be asserted together with the resets of the
bridge ports, the DRAM port and the back end. No port accepts a transfer
while ``rst_n`` is low, and every port can accept one in the first cycle
after it rises. Firmware then reloads the top bitmap level (tracker
``TRK_CTRL.RELOAD``) before it enables the controller, after it has repaired
any bitmap line that the tracker gave up (see Allocation tracker, Bitmap
DRAM errors).

Clearing CC.EN is a controller reset. Fetching and dispatch stop, commands
without an outstanding back-end request are dropped without a CQE, and
CSTS.RDY clears once every outstanding AXI response and every outstanding
back-end response has arrived. The tracker keeps its table and cache across
it, and its fatal state, so CSTS.CFS stays set if the tracker set it. Host data that was already being read for a dropped command is still
placed in the command's slot when it returns, and the slot is freed only
after that, so the data is discarded and never reaches the back end. A
dropped Read keeps each slot until its back-end data, or a fill that had
started before CC.EN cleared, is in the slot and the DMA engine has finished
every host write that reads it. A fill that had not started is not written,
and its slot is freed without it. The beats of those writes that are formed
after CC.EN clears carry no byte strobe, so they do not change host memory.

A slot that the watchdog has fenced and whose command has completed is the
one exception. Neither the controller reset nor a shutdown waits for its
late back-end response, so RDY clears and SHST reaches 10b while the
response is still outstanding. The slot stays fenced across the controller
reset. When the response arrives, also in the first cycle after RDY clears
or SHST becomes 10b, it frees the slot and raises no stale event. The
drain Flush of a shutdown is sent after every write that completed before
the fence as well as after the later ones. A fenced drain Flush does not
hold the controller reset either, but SHST stays 01b until its late
response arrives (scheduler, Stop, clear and shutdown). A hard reset clears every
fenced slot, so a response that arrives after it is dropped as stale.

Unit sections
-------------

.. toctree::
   :maxdepth: 1
   :glob:

   interface/*
