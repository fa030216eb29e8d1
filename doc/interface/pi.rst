Protection engine
=================

The protection engine checks or inserts the 8-byte T10 protection
information (PI) of each block as a unit streams between a slot and the back
end. The scheduler places ``bnv_pi_wr`` in its write path, from the slot to
the back end, and ``bnv_pi_rd`` in its read path, after the fill mux and
before the slot. Both share one datapath (``bnv_pi_core``) and differ only
in what a failed check does to the beats.

Each engine is a three-stage pipeline followed by a two-entry output FIFO.
The first stage registers the beat, the second computes the beat's 256-bit
CRC term with an XOR matrix, and the third folds the term into the running
guard of the block. Metadata beats are checked or rebuilt on their way into
the output FIFO. Every stage stalls together on the registered space of the
output and result FIFOs, so one beat per cycle passes when the consumer is
always ready. A beat appears at the output three cycles after it is taken.

Ports
-----

Both modules have the same ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_ctx_*``, ``o_ctx_ready``
     - ``pi_ctx_t`` stream in
     - One context per unit, before or with the unit's first beat. Up to
       four are held.
   * - ``i_beat_*``, ``o_beat_ready``
     - ``be_wbeat_t`` stream in
     - The unit's beats in media layout, ``last`` on the final beat
   * - ``o_beat_*``, ``i_beat_ready``
     - ``be_wbeat_t`` stream out
     - The same beats, with rebuilt metadata in insert mode and ``poison``
       on a failed unit's last beat (``bnv_pi_wr`` only)
   * - ``o_res_*``, ``i_res_ready``
     - ``pi_res_t`` stream out
     - One result per unit (slot, status), after the unit's last beat has
       entered the output FIFO

``o_ctx_ready`` and ``o_beat_ready`` are low while ``rst_n`` is low and can
be high in the first cycle after it. A beat is taken only when its unit's
context has arrived. The engines have no registers.

Unit format
-----------

A unit of ``nblocks`` blocks arrives as its data beats (16 for each 512-byte
block, 128 for a 4 KiB block) followed, in check and insert modes, by its
metadata beats. For 512-byte blocks the metadata of block *i* is in beat
*i* / 4, bytes 8 (*i* mod 4) to 8 (*i* mod 4) + 7, so a unit has
ceil(``nblocks`` / 4) metadata beats. A 4 KiB block has one metadata beat
with bytes 0 to 7 valid. Beat byte *j* is data bits 8 *j* + 7 to 8 *j*. In
pass mode the engine follows ``last`` and does not count beats, so metadata
beats are optional.

The PI of a block is laid out as follows, every field big-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 1
     - Guard, CRC-16 T10-DIF (polynomial 8BB7h, initial value 0, no
       reflection, no final XOR) over the block's data bytes in address
       order
   * - 2 to 3
     - Application tag
   * - 4 to 7
     - Reference tag

Modes
-----

.. list-table::
   :header-rows: 1

   * - Mode
     - Beats out
     - Status
   * - ``PI_PASS``
     - Unchanged
     - Success
   * - ``PI_CHECK``
     - Unchanged, except ``poison`` on the last beat of a failed unit in
       ``bnv_pi_wr``
     - Success, or the error of the first failing block
   * - ``PI_INSERT``
     - The PI of every block replaced by the computed guard, ``apptag``
       and the expected reference tag. Other bytes of the metadata beats
       are unchanged.
     - Success

The expected reference tag of block *i* of the unit is ``reftag`` + *i*
(modulo 2\ :sup:`32`) for types 1 and 2, and ``reftag`` for type 3.

In check mode a block is checked unless its ``skip`` bit is set, ``pi_type``
is 0, or its PI carries the escape value: application tag FFFFh for types 1
and 2, or application tag FFFFh with reference tag FFFFFFFFh for type 3. A
checked block fails on the first of these that applies:

.. list-table::
   :header-rows: 1

   * - Check
     - Enabled by
     - Status
   * - Guard differs from the CRC of the data
     - ``prchk[2]``
     - End-to-end Guard Check Error (SCT 2h, 82h)
   * - (application tag XOR ``apptag``) AND ``appmask`` is not zero
     - ``prchk[1]``
     - End-to-end Application Tag Check Error (SCT 2h, 83h)
   * - Reference tag differs from the expected one, types 1 and 2 only
     - ``prchk[0]``
     - End-to-end Reference Tag Check Error (SCT 2h, 84h)

The result reports the lowest-numbered failing block of the unit.

The result FIFO holds two results. When it is full the engine stops taking
beats, so you must take results while you stream beats.

Throughput
----------

With the consumer always ready, the unit testbench passes four units of
eight 512-byte blocks (520 beats) through ``bnv_pi_wr`` in insert mode in
526 cycles, counted from the first context to the last result.

Reset
-----

``rst_n`` empties the context queue, the pipeline and both FIFOs. A unit cut
by a reset gives no result, and its remaining beats must not be sent after
the reset.
