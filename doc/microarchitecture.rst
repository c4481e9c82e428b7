Coswig-HIST microarchitecture
=============================

The block is a chain of seven units on one clock. Work moves forward over
valid/ready streams in job order, and a job's end travels as a marker behind
its last data, so no unit needs a global drain signal. The externally visible
behaviour is in the interface specification. This note fixes the streams and
signals between the units.

.. code-block:: text

   s_axil --> csw_regs --(job context)--> fetch, index, private, out   irq <-- csw_regs
                 ^  ^ set release, retirement
   m_axi AR/R --> csw_fetch --> csw_index --> csw_private --> csw_conflict --> csw_bins
                                                                                 |  ^ readout
   m_axi AW/W/B <-------------------------------------------------------------- csw_out

Conventions
-----------

* Every stream is valid/ready. A transfer happens in a cycle where both are
  high. Valid never waits for ready, and once high it stays high with stable
  payload until the transfer.
* Lane-indexed buses are packed with lane 0 in the low bits
  (``bus[l*W +: W]``).
* Control state is reset synchronously by ``rst_n``. Data registers whose
  value is qualified by a valid bit are not reset.
* A marker beat carries no data. Its ``*_read_error`` bit is set when the
  job's reads failed. On data beats that bit is 0.
* Widths come from ``rtl/include/csw_defs.vh`` and from the top's
  parameters. Derived widths used below:

  ===================  ==========================================  =====  =====
  Name                 Value                                       Large  Small
  ===================  ==========================================  =====  =====
  ``BIN_INDEX_WIDTH``  ``$clog2(SHARED_BINS)``                     12     10
  ``BANK_ADDR_WIDTH``  ``$clog2(SHARED_BINS / BANKS)``             8      7
  ``UPDATE_WIDTH``     ``CSW_PRIV_WIDTH + $clog2(LANES)``          28     26
  ``MERGE_WIDTH``      ``UPDATE_WIDTH + $clog2(LANES)``            32     28
  ``WORDS_PER_BEAT``   ``AXI_DATA_WIDTH / 64``                     4      1
  ===================  ==========================================  =====  =====

Job context
-----------

csw_regs dispatches one job at a time by a one-cycle ``job_push`` with the
job's fields on the ``job_*`` wires. Fetch, index, private and out each keep
the fields they need in a small context FIFO, and assert their own
``job_ready`` while that FIFO has room. ``job_ready`` depends only on the
unit's own FIFO level, never on ``job_push``. csw_regs pushes only when all
four are high. A unit pops its context when it has finished the job (at the
job's marker, or at retirement for csw_out).

Inside csw_regs, the ``job_*`` fields come from the candidate register of
the descriptor queue (csw_desc_queue inside csw_regs_queue, which also holds
the shadow registers) and from the verdict of csw_regs_check. csw_regs
itself keeps the register map, the dispatch gating and the interrupt. Its
AXI4-Lite slave (csw_axil_slave), byte merge (csw_byte_merge) and
completion entries (csw_done_queue) are common modules in ``rtl/common``,
shared with csw_ccl_regs of Coswig-CCL.

=======================  ======  ================================================
Signal                   Width   Meaning
=======================  ======  ================================================
``job_push``             1       dispatch strobe
``job_empty``            1       bad descriptor; the job is only a marker
``job_mode``             1       0 histogram, 1 spectral
``job_format``           2       pixel format code
``job_private``          1       the job takes the private path
``job_src_base``         40      ROI base address
``job_src_stride``       24      row stride in bytes
``job_width``            16      ROI width in pixels (N in spectral mode)
``job_height``           16      ROI height in rows
``job_dst_base``         40      output base address
``job_shift``            4       histogram shift
``job_offset``           16      histogram offset
``job_bins``             13      value bins per tile, B
``job_tiles_x``          13      tile columns
``job_tiles_y``          13      tile rows
``job_tile_width``       16      tile width in pixels
``job_tile_height``      16      tile height in rows
``job_pairs``            4       spectral pairs P, 1 to 8
``job_k1``, ``job_k2``   8 x 6   pair j in bits ``[6*j +: 6]``
``job_value_bins``       13      ``T * B`` or ``P * M``
``job_sweep_period``     24      sweep period sampled at dispatch
=======================  ======  ================================================

Bin sets are not in the context. Jobs take sets 0, 1, 0, 1 in dispatch order,
so every unit that needs the set toggles its own set bit at each marker.

Pixel groups (csw_fetch to csw_index)
-------------------------------------

=====================  ===================  ======================================
Signal                 Width                Meaning
=====================  ===================  ======================================
``grp_valid/ready``    1                    handshake
``grp_marker``         1                    end of job
``grp_read_error``     1                    on the marker: the job's reads failed
``grp_pixels``         ``LANES x 16``       pixel values, masked to the format width
``grp_lane_valid``     ``LANES``            lane holds a pixel
``grp_row``            16                   ROI row of the group
``grp_column``         16                   ROI column of lane 0
=====================  ===================  ======================================

Lane l of a group holds column ``grp_column + l``. ``grp_column`` is a
multiple of ``LANES``. Only a row's last group, or the group cut short by a
read error, can have lanes off, and the valid lanes are then the low ones.
Groups come in row order, left to right. Every job, empty or not, ends with
exactly one marker.

Lane updates (csw_index to csw_private)
---------------------------------------

=====================  ==============================  ===============================
Signal                 Width                           Meaning
=====================  ==============================  ===============================
``upd_valid/ready``    1                               handshake
``upd_marker``         1                               end of job
``upd_read_error``     1                               on the marker
``upd_lane_valid``     ``LANES``                       lane carries an update
``upd_side``           ``LANES x 2``                   bit 0 underflow, bit 1 overflow
``upd_bin``            ``LANES x BIN_INDEX_WIDTH``     shared bin, ignored for side lanes
``upd_weight``         ``LANES x 17``                  signed weight
=====================  ==============================  ===============================

A histogram beat has weight +1 on every valid lane. A spectral job issues one
beat per group and pair, pair 0 first. A spectral weight is ``+x`` or ``-x``.
Side updates occur only in histogram jobs. At most one side bit of a lane is
set.

Accumulate updates (csw_private to csw_conflict)
------------------------------------------------

The same fields with ``acc_`` names, and weights ``UPDATE_WIDTH`` wide. A beat
is one of:

* a pass-through beat of a direct job, lane for lane as it came in;
* the side lanes of a private job's beat, together with any threshold
  flushes of that beat (each in its own lane, with the lane's bin and the
  flushed value);
* a word flush on lanes 0 and 1, carrying bins ``2w`` and ``2w + 1`` with
  their sums over all lanes;
* a marker, after every update of its job.

Zero weights may be dropped anywhere. Lanes may be valid in any pattern.

Bank queues (csw_conflict to csw_bins)
--------------------------------------

One stream per bank. Bank b receives the value bins whose
``bin mod BANKS == b``, at bank address ``bin / BANKS``.

=======================  ============================  ======================================
Signal                   Width                         Meaning
=======================  ============================  ======================================
``bank_valid/ready``     ``BANKS``                     handshake per bank
``bank_marker``          ``BANKS``                     end of the set's job in this bank
``bank_read_error``      ``BANKS``                     on a marker
``bank_set``             ``BANKS``                     bin set of the entry
``bank_addr``            ``BANKS x BANK_ADDR_WIDTH``   address within the bank
``bank_weight``          ``BANKS x MERGE_WIDTH``       signed merged weight
``side_valid``           2                             bit 0 underflow, bit 1 overflow
``side_set``             1                             bin set of the side updates
``side_weight``          ``2 x MERGE_WIDTH``           signed weights, underflow low
=======================  ============================  ======================================

The side updates have no ready. csw_bins takes one of each every cycle. A
marker enters every bank queue in the same cycle, after every entry of the
beats before it, so a side update always reaches csw_bins before its job's
marker leaves any queue. No job starts before both units report ``init_done``,
so no side update arrives while csw_bins is still clearing.

Set state and readout (csw_bins and csw_out)
--------------------------------------------

===================  ==============================  ==========================================
Signal               Width                           Meaning
===================  ==============================  ==========================================
``set_drained``      2                               every bank has retired the set's marker
``set_overflow``     2                               a bin or side bin of the set was clamped
``set_read_error``   2                               the set's marker carried a read error
``set_release``      1                               strobe from csw_out: set read out, cleared
``set_release_id``   1                               which set
``rd_valid``         1                               readout request, no ready
``rd_set``           1                               set to read
``rd_side``          1                               read the side bins instead of value bins
``rd_bin``           ``BIN_INDEX_WIDTH``             first bin, a multiple of ``WORDS_PER_BEAT``
``rd_data_valid``    1                               exactly ``CSW_READOUT_LATENCY`` after
                                                     ``rd_valid``
``rd_data``          ``WORDS_PER_BEAT x 48``         bins ``rd_bin`` up, word 0 low
===================  ==============================  ==========================================

Every readout request reads ``WORDS_PER_BEAT`` consecutive bins and writes 0
to each. With ``rd_side`` the two side bins act as a two-bin array, underflow
at bin 0 and overflow at bin 1, and words past bin 1 read 0. csw_out issues
requests only for a drained set, and has written 0 into every bin it read
before it strobes ``set_release``. ``set_release`` clears the set's drained,
overflow and read-error flags. csw_regs counts the same strobe as the set
being free again.

csw_bins raises ``init_done`` once both sets are clear after reset, and keeps
``bank_ready`` low until then. csw_private raises its own ``init_done`` once
its arrays are clear.

Retirement (csw_out to csw_regs)
--------------------------------

``retire_valid`` strobes once per job in dispatch order, with
``retire_read_error``, ``retire_write_error`` and ``retire_overflow``. csw_regs
already holds the job's tag, path and configuration error in the job's
completion entry, which it reserved at dispatch.

Common cells
------------

===================  =============================================================
Module               Use
===================  =============================================================
``csw_fifo``         flop FIFO, show-ahead, ``WIDTH`` and ``DEPTH`` parameters,
                     ``push_valid/push_ready/push_data``,
                     ``pop_valid/pop_ready/pop_data`` and ``count``
``csw_skid``         two-entry skid buffer that registers ready and data,
                     ``s_valid/s_ready/s_data`` to ``m_valid/m_ready/m_data``
``csw_ram_1r1w``     RAM wrapper with ``WIDTH`` and ``DEPTH``: ``rd_en``, ``rd_addr``
                     and ``rd_data`` two cycles later; ``wr_en``, ``wr_addr``,
                     ``wr_data`` and a bit mask ``wr_mask``. A read of the address
                     written in the same cycle returns the old data. Arrays up to
                     4,096 bits are flops; larger ones are tiled from
                     ``fakeregfile_128x64`` macros.
===================  =============================================================
