csw_hdr_tnr design notes
========================

csw_hdr_tnr is the temporal denoise unit of Coswig-HDR. It takes merged
groups from csw_hdr_merge, measures motion as the sum of q over the 3x3
window around each pixel, blends the merged value with the previous frame's
value by a factor chosen from that motion, and hands one group of eight
output words a cycle to csw_hdr_out. The window needs the row below the
centre, so the unit emits row ``y - 1`` while row ``y`` arrives and sends the
job's last row in a drain pass after the job's marker.

The RTL is split into ``csw_hdr_tnr`` (step issue, q stages, output FIFO and
its credits), ``csw_hdr_tnr_window`` (the three line buffers, column sums
and the window registers) and ``csw_hdr_tnr_blend`` (motion sum, motion
index, blend factor, product and rounding, one lane per pixel).

Ports
-----

======================  ====  ========================  ===============================================
Port                    Dir   Width                     Use
======================  ====  ========================  ===============================================
``param_sets``          in    ``PARAM_SETS x 780``      packed parameter sets of csw_hdr_regs
``mrg_valid``           in    1                         a merged group or a marker is offered
``mrg_ready``           out   1                         from registers only, low during reset
``mrg_marker``          in    1                         end of a job, no pixels
``mrg_read_error``      in    1                         the job's reads failed (on a marker only)
``mrg_value``           in    ``8 x 24``                merged value acc of each lane
``mrg_flags``           in    ``8 x 4``                 ghost bits 0 to 2 and the clipped bit
``mrg_prev``            in    ``8 x 24``                previous frame value p of each lane
``mrg_row``             in    12                        row of the group
``mrg_column``          in    12                        column of lane 0
``mrg_first``           in    1                         first group of the row (not used)
``mrg_last``            in    1                         last group of the row
``mrg_temporal``        in    1                         the job denoises
``mrg_set``             in    2                         parameter set of the job
``res_valid``           out   1                         a result group or a marker is offered
``res_ready``           in    1                         csw_hdr_out takes it
``res_marker``          out   1                         end of a job
``res_read_error``      out   1                         the job was cut by a read error
``res_words``           out   ``8 x 32``                output words, lane l at ``[32l +: 32]``
``res_row``             out   12                        row of the result group
``res_column``          out   12                        column of lane 0
``res_last``            out   1                         last group of the row
======================  ====  ========================  ===============================================

``MAX_WIDTH`` sets the depth of the line buffers (``MAX_WIDTH / 8`` groups,
512 in the shipped build). ``LANES`` must be 8.

Steps
-----

Every cycle the unit issues at most one step into a pipeline that never
stalls. A step is one of the following, and each emits at most one result
group:

* an incoming group (g, y), which reads the line buffers at group g, writes
  its own q and centre data there, and emits centre group (g - 1, y - 1)
  when g and y are both above 0,
* the spare step after the last group of a row y above 0, which emits the
  row's last centre group (NG - 1, y - 1),
* a drain step at group g, which reads the buffers without writing and
  emits (g - 1) of the last row, followed by its own spare step,
* a marker, which emits the marker.

NG is ``WIDTH / 8``. A centre group (g, r) is thus emitted by the incoming
group ``(min(g + 1, NG - 1), r + 1)``, and the last group of a row one cycle
later. The spare step and the drain take input cycles, so ``mrg_ready`` is
low while either is owed. Row 0 emits nothing and has no spare step.

A marker without a read error after a job with at least one group starts
the drain. The first drain step is issued in the cycle that takes the
marker, the other NG - 1 follow, then the spare step and the marker, so the
next job's first group is taken NG + 2 cycles after the marker. Each step
carries its job's set and temporal flag. The drain steps and the spare steps
take them from the last group that entered, which belongs to the same job
because the next job waits for the drain.

Line buffers
------------

The three buffers sit behind ``csw_ram_1r1w``, each ``MAX_WIDTH / 8``
words deep. Every step that touches them reads and writes one word at the
same group in the same cycle, so each buffer sees at most one read and one
write a cycle.

===============  ==========  ===============================================
Buffer           Word        Contents
===============  ==========  ===============================================
even q rows      8 x 8       q of the last even row
odd q rows       8 x 8       q of the last odd row
centre row       8 x 52      acc, p and flags of the last row, lane by lane
===============  ==========  ===============================================

Incoming row y writes its q into the buffer of its parity, over row
``y - 2``. The read of the same word in the same cycle returns row ``y - 2``
(the top of the window), and the other buffer holds row ``y - 1`` (the
middle). Row 0 is written to both buffers, so row 1 finds row 0 above and
above that, which repeats the top edge. The centre buffer is rewritten the
same way and returns row ``y - 1``. The drain addresses the buffers as an
incoming row L + 1 would (L is the last row) but writes nothing, and the
middle row stands in for the missing row below, which repeats the bottom
edge. A frame of height 1 therefore uses its one row three times.

The read data arrive two cycles after the RAM stage. The incoming q is
delayed by the same two stages to meet them.

Window
------

At the RAM stage plus two, the three rows of q are added column by column
(10 bits). Every step shifts the window registers by one group: the newest
column sums, the column sums of the group before (the centre group) and the
last column of the group before that. The centre data shift along with
them. The centre group's left neighbour is that last column, or its own
column 0 when it is the first group of its row. Its right neighbour is
column 0 of the newest group, or its own last column for the spare step.
The spare step shifts in nothing useful, and it is the only step that
needs the right edge repeated.

Motion index and blend
----------------------

Each lane follows the HDR interface specification, section Temporal denoise.
Without temporal denoise the blend factor is forced to 256 and the motion
index to 0. A factor of 256 gives ``p + (acc - p)``, which is acc whatever
p is, so both kinds of job use one path and one row delay.
The product stage leaves ``BLEND[kidx] * (acc - p)`` as two carry-save
words from ``csw_hdr_multiply``, because the whole product in one stage was
the worst path of the block. ``p * 256 + 128`` is a concatenation, so the
output stage resolves the product, rounds and adds p in one three-input
add (``csw_hdr_round``, the same module as in the merge pair).

Pipeline
--------

==========  ======================================================================
Stage       Work
==========  ======================================================================
issue       choose the step, its group, parity and the centre it emits
difference  ``acc - p`` and ``p - acc`` per lane, ``DIFF_SHIFT`` of the step's set
q           magnitude, shift, saturation at 255
RAM         read and write the three buffers at the step's group
wait        read in flight, q delayed
columns     read data, column sums of three rows, window shift
motion      9-term sum (three column sums), ``acc - p``, ``msb(p)`` and its shift
factor      ``kidx = min(M >> shift, 15)`` and ``BLEND[kidx]``
product     25 x 9 signed product in carry-save form
output      three-input rounding add, word ``{kidx, clipped, ghost, out}`` into the FIFO
==========  ======================================================================

Every multiply and every add of 24 bits or more has a stage of its own. The
parameter fields are selected by the set index that travels with the step,
at the stage that uses them.

Flow control
------------

We use credits with an output FIFO. The pipeline behind the issue stage
never stalls, because a RAM read in flight cannot be held. A step that will
emit is issued only when the 12-entry result FIFO has an entry that no other
step has reserved, and the entry is released when its result leaves on
``res``. At full rate an entry is held for 11 cycles, so 12 entries keep one
group a cycle with ``res_ready`` high. With backpressure the issue stops,
``mrg_ready`` falls, and nothing is lost. The FIFO is 12 x 283 bits of
flops, inside the 4,096-bit limit for a flop array, which 16 entries
(4,528 bits) would pass. A depth that is not a power of two makes synthesis
warn that the FIFO's read can pass its end, which the wrapping pointers
never do.

Read errors
-----------

A marker with ``mrg_read_error`` starts no drain. Everything that the
received groups released has already been issued, so the marker follows the
last released group and leaves flagged. The groups emitted are exactly those
of the rule in the HDR interface specification, section Errors: (g, r) is
written when r is below ``HEIGHT - 1`` and ``(min(g + 1, NG - 1), r + 1)``
was received. A cut inside a row leaves no spare step, and a cut after the
last group of a row leaves the spare step, which is issued before the marker
is taken. The line buffers keep whatever the cut job wrote. The next job
overwrites every word of its row 0 before row 1 reads it, so nothing of the
cut job reaches it. A marker with no groups before it (an empty job) is
passed straight through, with its flag.

Reset
-----

The step valid bits, the pending spare, drain and marker states, the job
flag, the job's last row, set and temporal flag, and the reservation count
are reset, and the FIFO is empty after the first reset edge. The last row,
set and temporal flag are reset because a marker that comes before any group
of a job (a bad job, or a read error cut at group 0) takes them for its
step. The window registers, the line buffers and the data
stages are not reset. A row 0 overwrites the buffers, and the first group of
a row never uses the window registers of the group before. ``mrg_ready`` is
gated with ``rst_n`` and is high in the first cycle after reset.

Verification
------------

The unit testbench (``dv/units/hdr_tnr``) drives merged groups directly with
random acc, p and flags and random parameter sets, and compares every word
and position of every result group against a model in the testbench. The
model computes the whole frame from the denoise arithmetic of the
specification, with the window and its edge repeat and the read-error prefix
rule, and knows nothing of the unit's steps. The design starts from a
random state in every test. Groups are offered with random gaps and
``res_ready`` is random, except where a test says otherwise.

The bound checker asserts that both handshakes hold while valid, that
``mrg_ready`` is low in reset and during a spare step, a drain or a pending
marker, that each drain emits exactly NG groups, that a flagged marker
starts no drain, that a marker without a read error comes right after the
last group of a row or after another marker, that each line buffer write comes with the read of the same
word and that a q row and the centre row are written together, that the
FIFO is never pushed while full and never holds more than its reservations,
that no marker leaves without one having entered, and that the result groups
of each job come in raster order from (0, 0).

====================  ==================================================================
Test                  Content
====================  ==================================================================
``hdr-tnr-borders``   widths 16, 32, 48 and ``MAX_WIDTH`` (256) with heights 1 to 4,
                      all with temporal denoise, then 8 random jobs
``hdr-tnr-jobs``      40 jobs alternating temporal and non-temporal across the four
                      sets, with empty jobs (flagged and not) between them, first back
                      to back with no gap and ``res_ready`` high, then again with gaps
                      and backpressure
``hdr-tnr-errors``    48 jobs with read-error cuts at group 0, at the frame's last
                      group, after the whole frame, at the first and last group of a
                      row, one group into a row and at random groups, with gaps and
                      backpressure and then with neither
``hdr-tnr-random``    80 random jobs in four phases of random gap and backpressure
                      rates, one in six cut by a read error, one in fifteen empty
``hdr-tnr-rate``      ``MAX_WIDTH`` 4,096, no gaps, ``res_ready`` high: 1,024 x 16,
                      4,096 x 8 and 16 x 64, each checked against the rate rule below
``hdr-tnr-full``      ``MAX_WIDTH`` 4,096 (macros in the line buffers): rows of 4,096
                      with heights 3, 1 and 2, a cut in row 2, a non-temporal job and
                      6 random jobs
``hdr-tnr-reset``     random jobs under random traffic, reset for 1 to 5 cycles six
                      times, a group offered in the first cycle after each reset
====================  ==================================================================

``MAX_WIDTH`` is 256 except where the table says 4,096. The random data mix
fully random values, p of every magnitude with acc near it (so q, M and
kidx take their whole ranges), and the values 0, 1 and ``2^24 - 1``.

Before the first commit we applied six single-line faults to copies of the
RTL (left edge repeat dropped, drain parity inverted, rounding constant
zeroed, a spare step dropped, a drain after a read error, a deeper FIFO).
The tests caught all but the last, which does not change behaviour. These
runs are not part of ``make test``.

Outside ``make test`` we also ran ``hdr-tnr-jobs``, ``hdr-tnr-errors`` and
``hdr-tnr-random`` (the last with ``MAX_WIDTH`` 128) with seeds 101 to 124,
and ``hdr-tnr-borders``, ``hdr-tnr-reset`` and ``hdr-tnr-full`` with seeds
201 to 212, each from its own random start state. All 108 runs passed.
On commit ``4c475dc``, with the carry-save product, the seven tests passed
again on their own seeds. The other seeds were not run again.

The same testbench also built and passed ``hdr-tnr-borders`` in Verilator
(``--binary --timing --assert``). No coverage was collected.

Measured results
----------------

``make test-hdr-tnr-rate`` measured the following, with ``mrg_valid`` high
whenever a group was waiting and ``res_ready`` always high. The rule is one
cycle a group plus one spare cycle for every row after the first,
``NG * HEIGHT + HEIGHT - 1`` cycles from the first group to the marker, and
the test fails above it.

==========  =======  ============  =====  ==============
Frame       Groups   Input cycles  Rule   Groups a cycle
==========  =======  ============  =====  ==============
1,024 x 16  2,048    2,063         2,063  0.993
4,096 x 8   4,096    4,103         4,103  0.998
16 x 64     128      191           191    0.670
==========  =======  ============  =====  ==============

In the same test a result group left on ``res`` 10 cycles after the
incoming group that released it was taken, and the last group of a row 11
cycles after it. The next job's first group was taken NG + 2 cycles after
the marker (130, 514 and 4 cycles for the three widths).

Timing
------

``make synth SYNTH_UNITS=csw_hdr_tnr SYNTH_BUILDS=hdr`` synthesizes the unit
alone at the shipped size and the slow corner with the block's SDC. On
commit ``4c475dc``, with the carry-save product, it gave 33,829 cells and 36
macros (4 for each q buffer and 28 for the centre row), with a worst setup
slack of 1,017 ps at 2,604 ps before placement. The worst path runs from
the ``mrg_row`` input, through the row-0 test that decides whether a step
emits, into the reservation count. The unit has not been laid out, and no
gate-level run was made.

In ``make synth-hdr`` on commit ``94a91df`` the blend product was the
block's worst path, from ``factor_reg`` to ``product_reg[31:30]`` in lanes
0, 7, 6 and 1 (-90.5 to -19.1 ps), because synthesis built the product's
final add as a ripple chain. On commit ``28ce1b5``, with the product in
carry-save form, no endpoint of the unit was among the 200 worst of that
target, the last of which had 203 ps. The latency, the 12-entry FIFO and
the credits are unchanged, and ``make test-hdr-tnr-rate`` gave the same
results as before.

Before the carry-save product, on commit ``5d831d0``, we also ran the
equivalence check of that netlist against the RTL through
``equiv_check`` of the tools include, once as it is and once with both
designs held in reset for two cycles, each with the default budget of 900
seconds. Neither gave an answer (exit 2). The first found no relation
between the registers, and the second ran out of its budget. The netlist is
therefore not proved equal to the RTL. These runs have no make target.
