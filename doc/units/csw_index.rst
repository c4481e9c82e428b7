csw_index design notes
======================

csw_index turns every pixel group from csw_fetch into one lane update beat
for csw_private: a bin and a signed weight per lane, or an underflow or
overflow side bit. In histogram mode a group becomes one beat. In spectral
mode a group becomes one beat per frequency pair, pair 0 first. There is no
multiplier or divider on pixel data. Products that a job needs are built at
job start by repeated addition, and the per-group state is kept by counters.

The RTL is split into ``csw_index`` (context FIFO, job control, group
counters, lane pipeline and output register) and ``csw_index_setup`` (the
tables built at job start).

Ports
-----

=====================  ====  ==============================  ==========================================
Port                   Dir   Width                           Use
=====================  ====  ==============================  ==========================================
``job_push``           in    1                               dispatch strobe, only while ``job_ready``
``job_*`` fields       in    see the microarchitecture       mode, shift, offset, B, tile grid, N, pairs
``job_ready``          out   1                               the context FIFO has room
``grp_*``              in    ``LANES x 16`` pixels           pixel groups and the job's marker
``grp_ready``          out   1                               the group is taken (on its last pair)
``upd_*``              out   ``LANES x (2 + 12 + 17)``       lane updates and the marker (bin 10 bits
                                                             in the small build)
``upd_ready``          in    1                               csw_private takes the beat
=====================  ====  ==============================  ==========================================

Job control
-----------

The context FIFO is two entries deep. ``job_ready`` is its not-full flag and
depends on nothing else. The head job is started once every data beat of the
job before it has left the lane pipeline, because those beats read the same
tables. Markers read no table and may still be in flight. At start the head's
fields are copied into configuration registers, so the FIFO can pop when the
job's marker is issued while the job's last beats are still in the pipeline.

======  =========================================================================
State   Meaning
======  =========================================================================
IDLE    no job started; waits for a context and a drained pipeline
SETUP   tables are being built, ``grp_ready`` is low
RUN     groups are issued; the marker returns the unit to IDLE and pops the FIFO
======  =========================================================================

An empty job goes from IDLE straight to RUN without touching the
configuration, and only its marker passes.

Setup takes ``max(LANES + 2, 9)`` cycles (18 in the large build, 9 in the
small build). From a histogram job's marker being taken to the next job's
first group, ``make test-index-throughput-large`` measured 22 cycles when the
next job is a histogram and 29 when it is spectral, and
``make test-index-throughput-small`` measured 13 and 20, both on commit
``d151b91``. The tables are:

* multiples of B, ``i * B`` for i = 0 to ``LANES``, one addition a cycle;
* the boundary pattern, a bit at every multiple of the tile width below
  ``LANES``;
* ``Q = LANES / TILE_WIDTH`` and ``S = LANES mod TILE_WIDTH`` by repeated
  subtraction (Q saturates at ``LANES``), and ``TILE_WIDTH - S``;
* the tile row stride ``TILES_X * B`` by radix-4 shift and add, with 3B
  formed in the first cycle;
* per pair, the lane offsets ``(l * K2) mod N`` for l = 0 to ``LANES``, by
  adding K2 with a conditional subtract;
* the pair bases ``j * M`` for j = 0 to 7.

All table arithmetic is kept modulo ``2^BIN_INDEX_WIDTH``. Every entry that
a checked descriptor can use is below ``SHARED_BINS``, so nothing is lost.

Histogram mode
--------------

Each lane gets its own tile column, so any tile width from 1 runs at one
group a cycle. Per row we keep three counters for the group at the input:

* the boundary phase, the distance from lane 0's column to the next tile
  boundary (1 to ``TILE_WIDTH``, reset to ``TILE_WIDTH`` when ``grp_column``
  is 0);
* the column base, ``tx0 * B`` for the group's first tile column;
* the tile columns left, ``TILES_X - 1 - tx0``.

From one group to the next the phase moves by ``S``. When ``S`` reaches the
phase a boundary lies between the two lane-0 columns, so the column steps by
``Q + 1`` tiles instead of ``Q``. The step is clamped to the columns left and
the column base adds the matching entry of the multiples table. Both steps
are computed in parallel and selected at the end.

The group's boundary mask is the pattern shifted up by the phase (empty when
the phase is ``LANES`` or more). A lane's tile column is ``tx0`` plus the
prefix count of the mask up to the lane, clamped to the columns left, which
holds the last tile column at ``TILES_X - 1``.

Tile rows are counted when a group with ``grp_column`` 0 arrives. Row 0
resets the count. Otherwise the row within the tile row is incremented, and
at ``TILE_HEIGHT`` it wraps and, below the last tile row, the row base adds
``TILES_X * B``. The last tile row therefore takes any remainder.

Spectral mode
-------------

For pair j we keep the row phase ``(n1 * K1) mod N`` and the group phase
``(grp_column * K2) mod N``. The row phase adds K1 at every new row, and the
group phase adds the table's ``LANES`` entry after every group. Both are
reset at row and column 0. A lane's phase is the row phase plus the group
phase plus the lane offset, each below N, reduced by two conditional
subtracts. The bin is ``j * M + (p mod M)`` and the weight is ``+x`` below M
and ``-x`` from M on.

A group is held at the input for ``P`` cycles and ``grp_ready`` is high only
on the last pair. A marker in a spectral job also waits for the pair count to
reach the last pair, so the marker costs ``P - 1`` idle cycles once per job.
This keeps ``grp_ready`` a function of registers only.

Pipeline
--------

=======  =====================================================================
Cycle    Work
=======  =====================================================================
0        group counters, selection of the pair's phases, issue
1        ``x - OFFSET``, underflow, shift; boundary mask; row plus group phase;
         column base plus row base
2        log-depth prefix count of the mask and clamp; overflow compare
         against B; lane phase and its half
3        tile base plus multiple of B plus value; pair base plus half phase;
         weight sign; beat enters the output skid buffer
4        beat on ``upd_*``
=======  =====================================================================

The stages advance together while the output skid buffer has room. Its ready
is registered, so ``upd_ready`` reaches no stage logic. Lanes that are off
carry bin 0, weight 0 and no side bit. A side lane carries weight +1 and bin
0. Marker beats have every lane off, and their ``upd_read_error`` is the
group's.

Synthesis of the unit alone in the large build met the 2.604 ns clock at the
slow corner with 1,139 ps of slack (``make synth SYNTH_UNITS=csw_index
SYNTH_BUILDS=large`` on commit ``d151b91``). The worst path runs from
``grp_column`` through the spectral group phase update.

Verification
------------

The unit testbench drives random jobs against a model written from the
interface specification, with random group gaps and ``upd_ready``
backpressure, in both builds:

* ``index-histogram-*``: random offsets, shifts, B, formats and tile grids
  with tile widths 1, 2, 3, 15, 16, 17 and random ones, ROIs that end before,
  at and past the last tile column and row, flat frames, empty jobs, and read
  errors that cut a job short;
* ``index-spectral-*``: every even N from 4 to 64 and random sizes, random
  pairs including (0, 0) and pairs that share a factor with M, with junk in
  the unused histogram fields;
* ``index-throughput-*``: no gaps and no backpressure, with one group a
  cycle checked in histogram jobs and one every P cycles in spectral jobs;
* ``index-reset-*``: reset with two beats held by backpressure and a group
  pending, no valid or ready during reset, a job pushed in the first cycle
  after it, then random histogram jobs.

The bound checker asserts the handshakes, the context FIFO, the job states
and the beat invariants (no lanes on a marker, read error only on a marker,
at most one side bit, side bits only on valid lanes with weight +1, no
weight of -2^16).

The spectral phases follow *The Mapped Real Transform* reference thesis,
chapter 3.
