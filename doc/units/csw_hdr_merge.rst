csw_hdr_merge design notes
==========================

csw_hdr_merge turns each group of raw exposures from csw_hdr_fetch into one
merged 24-bit value and four flags per pixel, following the arithmetic of the
HDR interface specification, section Merge, bit for bit. It is a pipeline of
``LANES`` identical lanes with no state across groups, so every group is
merged on its own and the unit takes one group a cycle.

The unit is six modules. ``csw_hdr_merge`` holds the stall control, the
context pipeline, the parameter selection and the output skid buffer.
``csw_hdr_merge_lane`` linearizes the exposures of one pixel and forms the
knee factors, and ``csw_hdr_merge_pair`` blends one exposure pair. Each lane
holds ``EXPOSURES - 1`` pair instances in a chain. ``csw_hdr_multiply`` is
the carry-save multiplier that the lane and the pair use for all their
products, and ``csw_hdr_round`` is the rounded blend add of the pair.
``csw_hdr_set_select`` picks a parameter set by its index and gives zeros
for an index past the last set. The denoise unit uses all three as well.

Ports
-----

=================  ====  ===========  ================================================
Port               Dir   Width        Use
=================  ====  ===========  ================================================
``param_sets``     in    4 x 780      parameter sets, set s at ``[780s +: 780]``
``grp_valid``      in    1            group or marker offered
``grp_ready``      out   1            registered, low in reset
``grp_raw``        in    4 x 8 x 16   raw value of exposure i, lane l at
                                      ``[(8i + l) * 16 +: 16]``
``grp_*``          in    227          marker, read error, previous values, row,
                                      column, first, last, E, temporal, policy, set
``mrg_valid``      out   1            merged group or marker, low in reset
``mrg_ready``      in    1            may be low at any time
``mrg_value``      out   8 x 24       merged value of lane l at ``[24l +: 24]``
``mrg_flags``      out   8 x 4        ghost bits of pairs 0 to 2, then clipped
``mrg_*``          out   223          marker, read error, previous values, row,
                                      column, first, last, temporal, set
=================  ====  ===========  ================================================

Pipeline
--------

A group spends twelve stages in the lanes and then enters a two-entry skid
buffer, whose head drives ``mrg_*``. Each stage holds at most one multiply or
one add of 24 bits or more. A multiply ends its stage in carry-save form, as
two words whose sum is the product, and the add that resolves it is made in
the next stage together with the rounding constant or the accumulator.

========  ============================================================================
Stage     Work
========  ============================================================================
1         black level subtract with the floor at 0, knee subtract, saturation
          compare, gain and slope select
2         gain multiply (16 x 20) and slope multiply (16 x 16) to carry-save words
3         gain product add with rounding and clamp to 24 bits, slope product add
          and alpha clamp to 256, clipped flag, ``BASE`` and ``SHIFT`` select of
          pair 0
4         pair 0: difference both ways, threshold ``BASE + (s >> SHIFT)``
5         pair 0: ghost compare, blend multiply (25 x 9 signed) to carry-save words
6         pair 0: rounding add, ghost and pass-through select, ``BASE`` and
          ``SHIFT`` select of pair 1
7 to 9    pair 1, as 4 to 6
10 to 12  pair 2, as 4 to 6
skid      output register
========  ============================================================================

A group taken at a clock edge is offered on ``mrg_*`` 13 cycles later when
nothing stalls. In ``make test-hdr-merge-rate`` the first group taken at
cycle t left at cycle t + 13, and 3,400 groups and markers came out in 3,400
consecutive cycles (1.000 groups a cycle).

Some points of the arithmetic that are not obvious from the specification:

* The gain product is resolved by one 36-bit add of its two carry-save
  words and 128, of which bits 35 to 8 are ``(d * GAIN + 128) >> 8``.
* The blend takes ``acc * 256 + 128`` and the two carry-save words of
  ``alpha * (s - acc)`` as one 35-bit add and keeps bits 31 to 8. This equals
  ``acc + ((alpha * (s - acc) + 128) >> 8)`` with the arithmetic shift, and
  the result always lies in 24 bits.
* ``csw_hdr_multiply`` forms one row per bit of the narrower operand
  and reduces the rows with 3:2 compressors, 16 rows in six levels and 9 rows
  in four. The rows of the blend hold ``s - acc`` sign extended to 35 bits and
  are summed modulo 2^35, which is exact because the product fits in 35 bits.
* The product ``alpha * (s - acc)`` is formed before the ghost test is known.
  A ghost then selects ``s`` (policy 1) or ``acc`` (policy 0) after the add,
  which is what an alpha of 256 or 0 gives exactly.
* A pair at or above E - 1 selects ``acc`` and leaves its ghost bit at 0, so E
  of 1 gives ``s_0``. The clipped flag looks at exposure E - 1 only.
* ``SHIFT`` of 24 to 31 shifts every bit of ``s`` out, so the threshold is
  ``BASE``.

Parameters by stage
-------------------

The groups of two jobs, and so of two parameter sets, can be in the pipeline
at once. Every group therefore carries its set index, and each stage that
needs parameters selects them with the index of the group it is working on:

* stage 1, from the port: black levels, knees and the saturation level, and
  the gains and slopes, which are registered for stage 2,
* the stage before each pair: that pair's ``BASE`` and ``SHIFT``, registered
  for the first stage of the pair.

Every select that feeds a multiply or the threshold add is made one stage
early, so the set multiplexer is never in series with them.

E and the ghost policy are read from the group's context at the last stage
of each pair. A set does not change while a job that names it is pushed and
not retired, so no stage can see a set change under a group.

The black level of lane l comes from quad position
``2 * (row mod 2) + ((column + l) mod 2)``. Stage 1 selects the two levels of
each exposure for the group's row parity, and each lane picks one by the
parity of its own column.

Flow control
------------

We stall the whole pipeline rather than run it free with credits. Every
stage register loads on ``advance``, which is the skid buffer's ``s_ready``,
a flop (its spare entry is empty). ``grp_ready`` is the same flop gated with
``rst_n``. ``mrg_ready`` only reaches the skid buffer, so it never runs
combinationally into the pipeline or to ``grp_ready``.

When ``mrg_ready`` falls, the group in stage 12 moves into the spare entry
and the pipeline stops in the next cycle. When ``mrg_ready`` returns, the
spare entry moves to the head and the pipeline moves again one cycle later.
The pipeline therefore loses one cycle per stall and none at full rate.

A credit scheme with an output FIFO would have needed at least 14 entries of
447 bits to cover the pipeline and keep one group a cycle, about 6,300 flops
more than the skid buffer. The price of the stall is the fanout of
``advance`` to every stage register of the eight lanes, which synthesis
buffers from a single flop.

Markers and pass-through fields
-------------------------------

A marker travels down the pipeline like any group, so order is kept without
any extra logic. Its lanes compute from whatever raw values it carries, and
``mrg_value`` and ``mrg_flags`` of a marker have no meaning. The previous
values, row, column, first, last, temporal, set and read error of every item
leave unchanged with it.

Reset
-----

The valid bits of the twelve stages and of the skid buffer are reset. The
stage data, the registered parameters and the set pipeline are not, because
nothing uses them without a valid bit. ``grp_ready`` and ``mrg_valid`` are gated with ``rst_n``, so both
are low in every cycle in which ``rst_n`` is low, and a group offered in the
first cycle after reset is taken at the first edge that samples ``rst_n``
high.

Limits
------

* ``EXPOSURES`` may be 2, 3 or 4. Only 4 has been simulated.
* ``grp_exposures`` must be 1 to ``EXPOSURES`` on groups. A value of 0
  behaves as 1, and a larger value as ``EXPOSURES``.

Verification
------------

The unit testbench (``dv/units/hdr_merge``) holds its own model of the
merge, written from the specification in 64-bit integers, and checks every
lane of every group and every pass-through field of every item against it.
Jobs are short runs of groups on a random set with a random E, policy,
raw format and temporal flag, each closed by a marker that is read-error
flagged one time in four and carries random pixel fields. A set is given new
random values only when none of its groups is in the unit, so groups of up
to four sets with different values share the pipeline. While ``grp_valid``
is low the port carries random values in every field.

Raw values are drawn around the black levels, the knees, the end of the
knee ramp, the saturation level and the top of the format, and for one pair
in two the shorter exposure is aimed at the ghost threshold above or below
``acc``. Parameters cover gains of 0, of the largest Q12.8 value and in
between, black levels above the raw values, slopes of 0 and 65,535, and
shifts of 0 to 31. The random tests fail unless the model saw each of these
cases a minimum number of times, and print the counts as
``CSW_MEASURE hdr-merge reach`` lines.

The bound checker (``dv/hdr/checkers/csw_hdr_merge_checker.sv``) asserts:

* ``grp_*`` and ``mrg_*`` held stable while valid and not ready,
* ``grp_ready`` and ``mrg_valid`` low in reset,
* groups and markers out never ahead of those in, and the groups in flight
  between the number of full stages and two more,
* the pipeline stalled only with both skid entries full, and the last stage
  kept under a stall,
* every item leaving in order with its pass-through fields, kept in a
  32-entry queue of the checker,
* ghost bits of pairs at or above E - 1 at 0.

The checker of the common skid buffer is bound as well. Every test starts
the unit from random state bits.

==========================  ===========================================================
Test                        Content
==========================  ===========================================================
``hdr-merge-random``        48 corner jobs (all gains 0, all gains largest, black
                            levels of 65,535, shifts of 24 and more, slopes of 65,535,
                            base 0 with slope 1) for every E and policy, then 400
                            random jobs, 80% ``grp_valid`` and 70% ``mrg_ready``
``hdr-merge-rate``          200 jobs of 2 rows of 8 groups on interleaved sets,
                            port always offered and always ready
``hdr-merge-backpressure``  as random with 300 jobs, 50% ``grp_valid`` and 25%
                            ``mrg_ready``
``hdr-merge-reset``         random jobs with reset for 1 to 5 cycles six times in
                            mid-traffic, and a group offered in the first cycle
                            after each reset
``hdr-merge-multiply``      ``csw_hdr_multiply`` alone in the gain, slope and
                            blend shapes, 1,000 vectors that cross single bits, all
                            ones and their neighbours, then 199,000 random ones,
                            each sum of the two words against the plain product
==========================  ===========================================================

Two faults were planted in copies of the RTL and run with
``hdr-merge-random``: a 3:2 compressor whose carry drops one of its three
terms, and the ``BASE`` and ``SHIFT`` select of every pair made for the group
one stage later. The test failed on both with ``CSW_ERROR`` lines for wrong
merged values and ghost bits. ``hdr-merge-multiply`` failed on the first and
on blend rows that were not sign extended.

In ``make test-hdr-merge-random`` the model counted 1,965 ghosts kept on the
longer exposure, 2,165 taken from the shorter one, 259 differences within one
LSB of the threshold, 3,430 clamped scaled values and 1,363 pixels clipped by
that clamp.

Timing
------

``make synth SYNTH_UNITS=csw_hdr_merge SYNTH_BUILDS=hdr`` on the RTL of commit
``f78ab68`` gave 111,991 cells, 17,453 of them registers, and a worst setup
slack of 105 ps at 2,604 ps before placement. All of the 200 worst endpoints
start at ``grp_set`` or ``param_sets``, which carry 30% of the period as input
delay. The worst runs from ``grp_set`` through the set select and the black
level subtract into stage 1.

In ``make synth-hdr`` on commit ``28ce1b5`` no endpoint of the merge was
among the 200 worst, the last of which had 203 ps. Timed again by hand from
that run's netlist with the same constraints (no make target), the worst
path of the merge had a slack of 260 ps. It starts at the group output
register of csw_hdr_fetch and ends in stage 1. On commit ``1f733a0``, with
whole 16 x 20 multiplies in stage 2, the same target had missed by 221 ps,
because synthesis built the final add of each product as a ripple chain
about 25 full adders long. The carry-save words cost about 2,400 registers
in the unit.

The unit has not been laid out. No equivalence check of the carry-save
multiplies against the earlier RTL has been run. A SAT proof of each of the
three multiplier shapes against the plain product was tried with Yosys and
gave no answer within 15 minutes, so the multiplies are unproved and rest on
the unit tests and the planted faults above.
