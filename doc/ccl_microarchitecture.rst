Coswig-CCL microarchitecture
============================

The block is a chain of seven units on one clock. Pixels move forward as
groups, runs, statistics commands and records over valid/ready streams in job
order, and a job's end travels as a marker behind its last data. The union
find is split over three units: csw_ccl_walk walks each row's runs against
the previous row's, csw_ccl_labels keeps the label pool and the tables the
walk reads, and csw_ccl_stats keeps one statistics record per label. The
externally visible behaviour is in the CCL interface specification. This note
fixes the streams and signals between the units.

.. code-block:: text

   s_axil --> csw_ccl_regs --(job context)--> fetch, runs, walk, out     irq <-- csw_ccl_regs
                  ^ retirement
   m_axi AR/R --> csw_fetch --> csw_ccl_runs --> csw_ccl_walk <--> csw_ccl_labels
                                                      |
                                                      v  gathers, commits, emits
                                                  csw_ccl_stats --> csw_ccl_out --> m_axi AW/W/B

Conventions
-----------

* Every stream is valid/ready. A transfer happens in a cycle where both are
  high. Valid never waits for ready, and once high it stays high with stable
  payload until the transfer.
* Control state is reset synchronously by ``rst_n``. Data registers whose
  value is qualified by a valid bit are not reset.
* Widths come from ``rtl/include/csw_ccl_defs.vh`` (``CSW_CCL_*``), from
  ``rtl/include/csw_defs.vh`` for what the fetch unit shares, and from the
  top's parameters. ``LABEL_WIDTH`` is ``$clog2(LABELS)`` (10) and
  ``RUN_INDEX_WIDTH`` is ``$clog2(MAX_WIDTH / 2)`` (11).
* RAMs of more than 4,096 bits sit behind ``csw_ram_1r1w`` (two-cycle read,
  1R1W register-file macros) or ``csw_ram_1rw`` (two-cycle read, one-port
  macros, one access a cycle). A read issued in cycle t returns its data in
  cycle t + 2, and a read of a word written in the same cycle returns the old
  word.

Job context
-----------

csw_ccl_regs dispatches one job at a time by a one-cycle ``job_push`` with
the job's fields on the ``job_*`` wires. Fetch, runs, walk and out keep the
fields they need in a context FIFO and assert their own ``job_ready`` port
(``fetch_job_ready``, ``runs_job_ready``, ``walk_job_ready`` and
``out_job_ready`` at the top) while that FIFO has room and ``rst_n`` is high.
It depends only on the unit's own FIFO level, never on ``job_push``.
csw_ccl_regs pushes only when all four are high and ``INIT_DONE`` is set. A
unit pops its context at the job's marker, and csw_ccl_out counts a job
against its ``job_ready`` until the job retires. An
empty job carries its descriptor's raw ``WIDTH`` and ``HEIGHT``, which may be
0 or above the maximum, and fetch and runs pass it as a marker alone
whatever they hold.

======================  =====  ====================================  ======================
Field                   Width  Meaning                               Used by
======================  =====  ====================================  ======================
``job_empty``           1      bad descriptor, the job is a marker   fetch
``job_format``          2      pixel format code                     fetch, runs
``job_src_base``        40     ROI base                              fetch
``job_src_stride``      24     row stride in bytes                   fetch
``job_width``           16     ROI width, 1 to 4,096 when not empty  fetch, runs
``job_height``          16     ROI height                            fetch
``job_connect8``        1      8-connectivity                        walk
``job_window_lo``       16     foreground window, low end            runs
``job_window_hi``       16     foreground window, high end           runs
``job_min_area``        25     smallest area kept                    out
``job_capacity``        24     records the output region holds       out
``job_dst_base``        40     output base, 64-byte aligned          out
======================  =====  ====================================  ======================

csw_ccl_regs takes its AXI4-Lite slave (csw_axil_slave), byte merge
(csw_byte_merge), descriptor queue (csw_desc_queue) and completion entries
(csw_done_queue) from ``rtl/common``, the same modules as csw_regs of
Coswig-HIST. The completion entry keeps the tag and the configuration
error. csw_ccl_out reports each retirement on ``retire_*`` (below), one
cycle each, in job order, and csw_ccl_regs always takes it, because the
entry was reserved at dispatch.

Pixel groups (csw_fetch to csw_ccl_runs)
----------------------------------------

The ``grp_*`` stream of csw_fetch, unchanged: ``LANES`` pixels of one row
with ``grp_lane_valid``, ``grp_row`` and ``grp_column`` (a multiple of
``LANES``), each row packed from its column 0, and after the job's last group
a marker (``grp_marker``) with ``grp_read_error``. After a read error the
group cut by the error holds only pixels of earlier beats (low lanes), and the
marker follows it. An empty job is a marker alone. See the csw_fetch design
notes.

Runs (csw_ccl_runs to csw_ccl_walk)
-----------------------------------

=====================  =====  ===================================================
Signal                 Width  Meaning
=====================  =====  ===================================================
``run_valid``          1      entry valid
``run_ready``          1      walk takes the entry
``run_kind``           2      ``RUN``, ``ROW_END`` or ``MARKER``
``run_read_error``     1      on ``MARKER``: the job's reads failed
``run_row``            12     row of a ``RUN`` or ``ROW_END``
``run_start``          12     first column of the run
``run_end``            12     last column of the run
``run_area``           13     pixels of the run
``run_sum_x``          23     sum of x over the run
``run_sum_x2``         35     sum of x * x over the run
``run_sum_value``      28     sum of the pixel values over the run
=====================  =====  ===================================================

For each row the stream holds the row's runs in column order, then one
``ROW_END`` (also for a row without runs). After the job's last row comes the
``MARKER``. After a read error, the runs that the interface specification
calls received are sent, a row whose every pixel was received gets its
``ROW_END``, the row cut by the error gets none, and the ``MARKER`` with
``run_read_error`` follows. A run is sent only when its end
is known: its next pixel is background and valid, or the run ends at column
``WIDTH - 1``. The payload fields other than ``run_kind`` are don't-care on
a ``MARKER``, and ``run_start`` to ``run_sum_value`` are don't-care on a
``ROW_END``. The walk holds a ``ROW_END`` or ``MARKER`` at the head of the
stream until its row's walk is done, so ``run_ready`` may depend on
``run_kind`` within the cycle. It takes a row's ``ROW_END`` in the cycle of
the row's last step or later, and no run of the next row before it.

Walk and labels (csw_ccl_walk with csw_ccl_labels)
--------------------------------------------------

csw_ccl_labels holds the free-label FIFO, the count of live labels, the
parent table, the last-run index table and the merge log (one bank of each
of the last two per row parity), and runs the end-of-row work. The walk
drives every request, and csw_ccl_labels has no other port but ``rst_n`` and
``init_done``.

=========================  =====  ====  =====================================================
Signal                     Width  Dir   Meaning (direction seen from the labels unit)
=========================  =====  ====  =====================================================
``alloc_valid``            1      out   a free label is at the FIFO head
``alloc_label``            10     out   that label
``alloc_exhausted``        1      out   every label is live
``alloc_take``             1      in    the walk takes ``alloc_label`` this cycle
``free_valid``             1      in    the walk frees a completed root this cycle
``free_label``             10     in    that root
``parent_rd_en``           1      in    parent lookup
``parent_rd_label``        10     in    label to look up
``parent_rd_root``         10     out   its parent, in the cycle two after the lookup
``lastrun_rd_en``          1      in    last-run index lookup
``lastrun_rd_parity``      1      in    row parity of the bank
``lastrun_rd_label``       10     in    class root
``lastrun_rd_index``       11     out   index of the class's last run, two cycles later
``lastrun_wr_en``          1      in    last-run index write
``lastrun_wr_parity``      1      in    row parity of the bank
``lastrun_wr_label``       10     in    class root
``lastrun_wr_index``       11     in    run index in its row
``merge_valid``            1      in    the walk logs a union this cycle
``merge_parity``           1      in    parity of the row being walked
``merge_loser``            10     in    losing root
``merge_winner``           10     in    winning root
``row_end_valid``          1      in    end-of-row work for the row of ``row_end_parity``
``row_end_parity``         1      in    parity of the row just walked
``row_end_ready``          1      out   the request is taken
``rebuild_valid``          1      in    refill the pool and clear both merge logs
``rebuild_ready``          1      out   the request is taken
``tables_ready``           1      out   no end-of-row work or rebuild is running and every
                                        parent write of it has landed
``init_done``              1      out   the pool has been filled once after reset
=========================  =====  ====  =====================================================

Rules the two units keep:

* ``alloc_exhausted`` and ``alloc_valid`` are registers. A label taken in
  cycle t is live from cycle t + 1. A label freed by ``free_valid`` in cycle t
  counts as free from cycle t + 1 (``alloc_exhausted`` falls then), and
  reaches the FIFO head a few cycles later. An allocating step with
  ``alloc_exhausted`` high is a label overflow. With ``alloc_exhausted`` low
  and ``alloc_valid`` low it stalls.
* Taking a label also writes its parent entry to itself. The walk writes no
  other parent entry.
* ``parent_rd_root`` and ``lastrun_rd_index`` answer every lookup, two cycles
  after it, and are don't-care in other cycles. A lookup may be issued every
  cycle.
* A row end with parity p replays bank p of the merge log in reverse order,
  one entry a cycle, setting each loser's parent to its winner's parent and
  forwarding the parents of its own entries still in flight, so that every
  label written in that row resolves to its class root in one lookup. In
  parallel it frees every loser in bank 1 - p, one a cycle, and then empties
  that bank. ``tables_ready`` is low from the cycle after the request is
  taken until the last parent write has landed, so a lookup issued while it
  is high sees the replayed table.
* ``rebuild_valid`` is sent after a job that stopped on a read error or a
  label overflow. The pool then holds every label again and both merge log
  banks are empty when ``tables_ready`` rises. While ``tables_ready`` is low
  the walk drives none of ``alloc_take``, ``free_valid``, ``merge_valid``,
  ``parent_rd_en``, ``row_end_valid`` and ``rebuild_valid``, and it never
  requests a row end and a rebuild in the same cycle. ``row_end_ready`` and
  ``rebuild_ready`` are high whenever the labels unit is idle.
* Of the refill latency L of the specification, the labels unit's end-of-row
  work takes at most 4 cycles beyond ``max(M(y), M(y-1))``, and the walk's
  lookahead refill and restart take the rest.
* After reset ``tables_ready`` and ``init_done`` are low until the pool holds
  every label, at most ``LABELS + 32`` cycles.

Statistics commands (csw_ccl_walk to csw_ccl_stats)
---------------------------------------------------

======================  =====  ===================================================
Signal                  Width  Meaning
======================  =====  ===================================================
``cmd_valid``           1      command valid
``cmd_ready``           1      stats takes the command
``cmd_kind``            2      ``GATHER``, ``COMMIT``, ``EMIT`` or ``MARKER``
``cmd_label``           10     label the command reads or writes
``cmd_fresh``           1      on ``COMMIT``: the label is new, its old record is
                               not read
``cmd_row``             12     on ``COMMIT``: row y of the chain
``cmd_area``            13     on ``COMMIT``: the chain's pixels in row y
``cmd_xmin``            12     on ``COMMIT``: first column of the chain's runs
``cmd_xmax``            12     on ``COMMIT``: last column of the chain's runs
``cmd_sum_x``           23     on ``COMMIT``: sum of x over the chain's runs
``cmd_sum_x2``          35     on ``COMMIT``: sum of x * x
``cmd_sum_value``       28     on ``COMMIT``: sum of pixel values
``cmd_read_error``      1      on ``MARKER``: the job stopped on a read error
``cmd_label_overflow``  1      on ``MARKER``: the job stopped on a label overflow
======================  =====  ===================================================

Commands take effect in stream order:

* ``GATHER`` reads the record of a label that lost a union and adds it into
  the chain accumulator.
* ``COMMIT`` forms the winner's new record as its old record (none when
  ``cmd_fresh``) plus the accumulator plus the chain's delta, whose y terms
  are formed here: ``sum y += y * area``, ``sum y^2 += y * y * area``,
  ``sum xy += y * sum x``, and ``ymin``, ``ymax`` from y. It writes the record
  and clears the accumulator.
* ``EMIT`` reads a completed blob's record and sends it to csw_ccl_out.
* ``MARKER`` clears the accumulator and passes the job's end, with its two
  flags, to csw_ccl_out behind every record of the job.

The walk may take the next job's runs once it has queued the current job's
``MARKER`` command, so commands of two jobs can be in the stream at once.

A label that is emitted and freed can come back as a new label a few steps
later, and its ``COMMIT`` with ``cmd_fresh`` follows the ``EMIT`` in the
stream, so in-order processing with forwarding among in-flight writes keeps
every record exact. Stats takes one command a cycle when its output is ready.

Records (csw_ccl_stats to csw_ccl_out)
--------------------------------------

==========================  =====  ================================================
Signal                      Width  Meaning
==========================  =====  ================================================
``rec_valid``               1      record or marker valid
``rec_ready``               1      out takes it
``rec_marker``              1      the job's end
``rec_read_error``          1      on the marker: read error
``rec_label_overflow``      1      on the marker: label overflow
``rec_area``                25     area
``rec_xmin``, ``rec_xmax``  12     columns of the bounding box
``rec_ymin``, ``rec_ymax``  12     rows of the bounding box
``rec_sum_x``               36     sum of x
``rec_sum_y``               36     sum of y
``rec_sum_x2``              48     sum of x * x
``rec_sum_y2``              48     sum of y * y
``rec_sum_xy``              48     sum of x * y
``rec_sum_value``           40     sum of pixel values
==========================  =====  ================================================

The record fields are 0 on a marker.

Retirement (csw_ccl_out to csw_ccl_regs)
----------------------------------------

=========================  =====  ================================================
Signal                     Width  Meaning
=========================  =====  ================================================
``retire_valid``           1      the oldest job retires this cycle
``retire_read_error``      1      read error
``retire_write_error``     1      a write response was not OKAY
``retire_label_overflow``  1      label overflow
``retire_capacity``        1      more kept records than the capacity
``retire_found``           24     blobs found
``retire_written``         24     records written
``retire_filtered``        24     blobs filtered
=========================  =====  ================================================

Units
-----

=================  ====================================================  ==================
Unit               Job                                                   Notes
=================  ====================================================  ==================
csw_ccl_regs       register slave, descriptor queue and check,           ``csw_ccl_regs``
                   dispatch, completion queue, errors, ``irq``
csw_fetch          ROI reads and pixel groups (shared with Coswig-HIST)  ``csw_fetch``
csw_ccl_runs       foreground window, runs and their sums                ``csw_ccl_runs``
csw_ccl_walk       run buffer, lookahead, walk, stack, chains            ``csw_ccl_walk``
csw_ccl_labels     label pool, parent, last-run index, merge log,        ``csw_ccl_labels``
                   end-of-row replay
csw_ccl_stats      statistics records, commits and emits                 ``csw_ccl_stats``
csw_ccl_out        filter, counts, record writes, retirement             ``csw_ccl_out``
=================  ====================================================  ==================

Each unit has design notes of its own, named after the unit (for example
the csw_ccl_walk design notes).
