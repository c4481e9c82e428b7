csw_ccl_runs design notes
=========================

csw_ccl_runs turns the pixel groups of csw_fetch into the run stream that
csw_ccl_walk consumes. It marks each pixel foreground, finds where runs begin
and end inside a group, and then sends one entry a cycle: a run with its
partial sums, a row end or the job's marker. A group costs one cycle for
every run end it holds, and one cycle when it holds none, so long runs pass
at a full group a cycle.

The RTL is split into ``csw_ccl_runs`` (context FIFO, input skid buffer,
foreground stage, scan stages, serializer and run FIFO),
``csw_ccl_runs_scan`` (levels of the segmented prefix sum of pixel values)
and ``csw_ccl_runs_sums`` (segment sums and the accumulation of runs that
span groups).

Ports
-----

=====================  ====  ===========================  ===========================================
Port                   Dir   Width                        Use
=====================  ====  ===========================  ===========================================
``job_push``           in    1                            dispatch strobe, only while ``job_ready``
``job_format``         in    2                            pixel format code
``job_window_lo``      in    16                           foreground window, low end
``job_window_hi``      in    16                           foreground window, high end
``job_width``          in    16                           ROI width
``job_ready``          out   1                            the context FIFO has room
``grp_*``              in    ``LANES x 16`` pixels        pixel groups and markers of csw_fetch
``grp_ready``          out   1                            registered, from the input skid buffer
``run_*``              out   see the microarchitecture    runs, row ends and markers
``run_ready``          in    1                            csw_ccl_walk takes the entry
=====================  ====  ===========================  ===========================================

``LANES`` must be a power of two, and ``MAX_WIDTH`` sets the column width
(12 bits for 4,096). The shipped values are 16 and 4,096.

Job context
-----------

Each pushed job leaves its format, window and last column (``WIDTH - 1``) in
a four-entry context FIFO. The foreground stage reads the head, and the
job's marker pops it as it enters that stage. The head is therefore always
the job of the group being marked. A group can only follow its job's push,
which a checker asserts.

Pipeline
--------

==========  ===================================================================
Stage       Work
==========  ===================================================================
skid        two-entry skid buffer, so ``grp_ready`` comes from a register
foreground  value masked to the format, window compare, run heads and tails,
            row end, masked values (registered)
scan 1      first half of the segmented prefix sum, head lane of each run,
            square of the group index (registered)
scan 2      second half of the prefix sum, into the serializer register
serializer  one event a cycle, lowest first
sums 1-5    lane sums from tables, products with the group index, segment
            sums, low and high half of the accumulate
run FIFO    eight entries, show-ahead, drives ``run_*``
==========  ===================================================================

The stages up to the serializer move together under one stall, which the
serializer drives. Behind it the sums pipeline never stalls. A step is taken
only when an entry of the run FIFO is reserved for its output, so the
serializer holds its group while the FIFO is full. The eight entries cover
the six cycles from a step to the FIFO, so the stream keeps its full rate
while ``run_ready`` stays high. In ``make test-ccl-runs-rate`` the first run
of the random-pixel job came 10 cycles after its first group was offered.

Foreground and events
---------------------

A pixel is foreground when its lane is valid and ``lo <= v <= hi``, where
``v`` is the pixel masked to the format width. The fetch unit masks pixels
already, and we mask again so that the unit does not depend on it.

A run's end is known only when the next pixel is valid and background, or
when the run ends at column ``WIDTH - 1``. Inside a group that is decided
from the group alone. For the last lane the next pixel sits in the next group,
so a run that ends there is found by the next group of the row, as a run that
ends in the column before it. Each group thus carries up to ``LANES + 3``
events, served lowest first:

* the end of a run at the column before the group,
* the end of a run at each lane,
* the row end, when the group holds column ``WIDTH - 1`` with its lane
  valid,
* the marker, which is a group of its own.

Moving the last lane's end to the next group never adds a cycle to a row,
because a group without events still takes one cycle. Every row end takes one
cycle of its own, since ``ROW_END`` is an entry of the stream. A row of
``W`` pixels whose groups hold ``k`` run ends each takes at most the sum of
``max(1, k)`` over its groups plus one cycle. ``make test-ccl-runs-rate``
checks this bound and measured the following with groups offered every
cycle and ``run_ready`` high.

===============================================  ========  ======  ================
Job (8-bit pixels, 16 rows)                      Pixels    Cycles  Pixels a cycle
===============================================  ========  ======  ================
1,024 wide, long runs                            16,384    1,043   15.71
512 wide, random pixels                          8,192     2,071   3.96
256 wide, all foreground                         4,096     283     14.47
===============================================  ========  ======  ================

Run sums
--------

With column ``c = g * LANES + i`` of lane ``i`` in group ``g``, a segment
of lanes ``a`` to ``b`` of one group has

* count ``n = b - a + 1``,
* sum of x ``n * g * LANES + S1``,
* sum of x^2 ``n * g^2 * LANES^2 + 2 * g * LANES * S1 + S2``,

where ``S1`` and ``S2`` are the sums of ``i`` and ``i^2`` over the
segment, read from two constant tables of 17 entries. The products are small
(``n`` has 5 bits, ``g`` 8 and ``g^2`` 16), so no divider and no full
multiplier is needed. The sum of values of a segment comes from a segmented
prefix sum over the lanes, restarted at each run head, in two registered
halves of two levels each.

The serializer sends each run's final segment with the run, and on a
group's last step also the open segment of the run that continues past the
group. The sums pipeline keeps one accumulator of the open run: a run that
started in an earlier group adds it to its final segment, and the open
segment starts the accumulator again or extends it. The 35-bit sum of x^2 is
accumulated in two halves, the low 18 bits in one stage and the high 17 bits
one stage later with the registered carries. The area is ``end - start + 1``.

Read errors
-----------

The cut group holds only its low lanes valid, and a cut at a group boundary
sends no partial group. Either way the marker with ``grp_read_error``
follows. A run whose next pixel was not received is neither ended nor sent,
and the marker clears the open accumulator. The row end event needs the
lane of column ``WIDTH - 1``, so a cut row gets no ``ROW_END`` while every
whole row before it does. A row that was received whole before the error
keeps its ``ROW_END``, and a run ending at its last column is sent. The
marker goes out with ``run_read_error`` set. An empty job is a marker alone
and leaves as a marker alone.

Reset
-----

Every valid bit, the context FIFO, the skid buffer, the FIFO reservation
count, the carry of the last lane's foreground and the accumulators are
reset. ``grp_ready``, ``job_ready`` and ``run_valid`` are gated with
``rst_n``, so they are low in every cycle in which ``rst_n`` is low. The
FIFOs and the skid buffer are empty after the first reset edge, so
``grp_ready`` and ``job_ready`` are high in the first cycle after ``rst_n``
rises, and a job and a group offered then are taken at the first edge that
samples ``rst_n`` high.

Verification
------------

The unit testbench (``dv/units/ccl_runs``) drives groups as csw_fetch packs
them and compares every entry against a model in the testbench, written from
the interface specification. Groups are offered with random gaps and
``run_ready`` is random. The bound checker
(``dv/ccl/checkers/csw_ccl_runs_checker.sv``) asserts stable run payloads
under backpressure, quiet outputs in reset, no context FIFO overflow or
underflow, a context for every group, no run FIFO overflow, an area that
matches the run's columns, sums of x within the run's bounds, and rows and
runs in order with background between runs.

=======================  ==========================================================
Test                     Content
=======================  ==========================================================
``ccl-runs-random``      run ends in every lane at periods 2 to 5, every width
                         from 1 to 17, whole rows of 16-bit pixels 200 and 4,096
                         wide, an empty
                         window and an empty job, then 200 random jobs of every
                         format, random windows, widths 1 to 200 and heights 1 to
                         12, one in six with a read error cut at a pixel, at a
                         group boundary, at a row boundary or after the last pixel
``ccl-runs-rate``        the three jobs of the table above, each checked against
                         the rate bound with 24 cycles of pipeline fill
``ccl-runs-reset``       random jobs under random traffic, reset for 1 to 5
                         cycles six times, new jobs pushed in the first cycle
                         after each reset
=======================  ==========================================================

The same testbench was also built with Verilator, where the random test
passed.

Timing
------

``make synth SYNTH_UNITS=csw_ccl_runs SYNTH_BUILDS=ccl`` synthesizes the unit
alone at the slow corner with the block's SDC. On commit ``db1fe49`` it gave 19,299 cells and a
worst setup slack of 1,151 ps at 2,604 ps, before placement, on a path from
the ``job_width`` input into the context FIFO. The unit has not been laid out.
