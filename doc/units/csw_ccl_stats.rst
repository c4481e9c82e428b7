csw_ccl_stats design notes
==========================

csw_ccl_stats keeps one statistics record per label and carries out the walk's
statistics commands in stream order, one a cycle. A record is read from a
``csw_ram_1r1w`` of ``LABELS`` words of 329 bits, merged with the chain
accumulator and the command's delta, and written back. Emitted records and job
markers leave through an 8-entry output buffer to csw_ccl_out. The RTL is
split into ``csw_ccl_stats`` (the read-modify-write pipeline, forwarding,
accumulator and output buffer) and ``csw_ccl_stats_terms`` (the pipelined
multipliers that form the y terms of a commit).

Ports
-----

==========================  ====  ============  ==============================================
Port                        Dir   Width         Use
==========================  ====  ============  ==============================================
``cmd_valid/ready``         in    1             one command a cycle, ``cmd_ready`` registered
``cmd_kind``                in    2             ``GATHER``, ``COMMIT``, ``EMIT`` or ``MARKER``
``cmd_label``               in    10            label read or written
``cmd_fresh``               in    1             on a commit, the old record is not read
``cmd_row``                 in    12            on a commit, row y of the chain
``cmd_area``                in    13            on a commit, the chain's pixels in row y
``cmd_xmin``, ``cmd_xmax``  in    12            on a commit, columns of the chain's runs
``cmd_sum_x``               in    23            on a commit, sum of x
``cmd_sum_x2``              in    35            on a commit, sum of x * x
``cmd_sum_value``           in    28            on a commit, sum of pixel values
``cmd_read_error``          in    1             on a marker
``cmd_label_overflow``      in    1             on a marker
``rec_valid/ready``         out   1             record or marker, held until taken
``rec_marker``              out   1             the job's end, record fields 0
``rec_read_error``          out   1             on a marker
``rec_label_overflow``      out   1             on a marker
``rec_area`` to             out   25 to 48      the record's fields, as in the CCL
``rec_sum_value``                               microarchitecture notes
==========================  ====  ============  ==============================================

The label width is ``$clog2(LABELS)``. ``LABELS`` is the only parameter.

Records
-------

A RAM word holds the fields in this order from bit 0: area (25), xmin, xmax,
ymin, ymax (12 each), sum x, sum y (36 each), sum x^2, sum y^2, sum xy (48
each) and sum of values (40). We merge two records field by field, adding the
sums and the area and taking the smaller minimum and the larger maximum of the
bounding box. The empty record has zero sums, minima of 4,095 and maxima of
0, so merging it leaves any record unchanged. The accumulator resets to it, a
fresh commit starts from it, and gathers, emits and markers use it as their
delta.

The RAM has no reset. Every command that reads a label follows a commit that
wrote it, so no read returns an unwritten word. The RAM is ``LABELS`` words
deep whatever the pool, and a pool of fewer than 128 labels on macros uses
their low words, because the RAM wrapper ties the upper macro address bits
to 0.

Pipeline
--------

Nothing inside the pipeline stalls. A command moves one stage a cycle from
its acceptance to the write or the output buffer, and the only flow control
is ``cmd_ready``.

=====  ==========  ====================================================================
Cycle  Stage       Work, counted from the cycle after acceptance
=====  ==========  ====================================================================
1      s1          command registered, first products
2      s2          RAM read of the label (not for a fresh commit or a marker)
3      s3          forwarding compare against the four commits ahead
4      P           old record selected (RAM, forwarded or empty) and merged with the
                   delta, which now holds the y terms
5      Q           merged with the accumulator, or the adjacent forward
6      write       a commit writes its record, emits and markers are in the buffer
=====  ==========  ====================================================================

The y terms (``y * area``, ``y * y * area`` and ``y * sum x``) do not depend
on the record, so csw_ccl_stats_terms starts them at s1 and delivers them at P.
No multiplier is wider than 12 x 13 bits. ``y * sum x`` is formed from two
12-bit halves of the sum, and ``y * y * area`` from the two halves of the
square, each pair added in the next stage.

Forwarding
----------

A read issued at s2 sees the RAM as written up to the cycle before, because a
read and a write of the same word in one cycle return the old word. The four
commits just ahead of a command have not been written when its read is issued,
so the pipeline forwards them:

==================  =================================  =============================
Commit ahead by     Its result at stage P              Taken from
==================  =================================  =============================
1                   still in stage Q                   write register, at stage Q
2                   being written                      write register
3                   written last cycle                 first history register
4                   written with the read              second history register
==================  =================================  =============================

The label compare is done at s3 and registered as a one-hot select, youngest
first, so stage P has a five-way AND-OR select in front of its adders. A
fresh commit takes the empty record and no forward. This makes an EMIT
followed by a fresh COMMIT of the same label exact at every spacing, since the
emit reads the old record and the commit ignores it.

Stage P adds the old record and the delta (a 48-bit add for the widest
fields). Stage Q adds that partial result and the accumulator. A command
right behind a commit of its own label cannot use the partial result, which
holds a stale old record. At Q it takes the commit's result from the write
register instead and adds its own delta. The accumulator is empty in that
case, because the commit ahead cleared it. A checker asserts this. Each loop
through the pipeline, from the write register or the accumulator back to
itself, therefore holds one select and one 48-bit add.

Each RAM address drives the address pins of all 48 macros of the shipped
RAM, so the registers behind them load every cycle and carry no enable
multiplexer, which would put that load inside a loop. The read address is
the s2 label itself, whose only other reader is the s3 label register. The
write address loads beside a copy of the write label that changes only with
a commit, and only that copy feeds the forwarding compares, so they do not sit
behind the macro load and synthesis does not merge the two. One copy of an
address register per macro column does not help in the RTL, because
synthesis joins equal registers (a build with six column slices came back
with one copy), so the remaining fanout is left to buffering in the layout.

Accumulator
-----------

At stage Q a gather adds its record into the accumulator, and a commit adds
the accumulator into its record and clears it. A marker clears it too, so a
job that stopped between a gather and its commit leaves nothing behind. Emits
do not touch it.

Output buffer
-------------

An emit or marker reserves one entry of the 8-entry output buffer when it is
accepted and frees it when it leaves on ``rec_*``. ``cmd_ready`` is a register
that is high while fewer than 8 entries are reserved, so a push into the
buffer never finds it full, however long ``rec_ready`` stays low. Because the
pipeline holds at most five commands, 8 entries keep one command a cycle while
``rec_ready`` is high. A record leaves 6 cycles after its emit was accepted.

``cmd_ready`` and ``rec_valid`` are registered and not gated with
``rst_n``. They are low from the first edge that samples ``rst_n`` low, and
may show their old values in the cycle before it, as the interface
specification allows. ``cmd_ready`` rises at the first edge that samples
``rst_n`` high, so a command offered in the first cycle after ``rst_n``
rises is taken at the second edge that samples it high. The accumulator, the
credit count and every stage's valid bit are reset. Records in the RAM are
not, so a job after a reset starts with fresh commits, as every job does.

Verification
------------

The unit testbench (``dv/units/ccl_stats``) drives command streams against a
model of the records, the accumulator and the output order written from the
CCL microarchitecture notes. It compares every field of every record, the
order of records and markers and the marker flags, and fails on unknown bits.
Random streams work over a window of a few labels so that most commands meet
a commit of their own label within the forwarding distance. Every test starts
the unit from a random state and has a cycle watchdog.

The bound checker (``dv/ccl/checkers/csw_ccl_stats_checker.sv``) asserts
stable payloads on ``cmd_*`` and ``rec_*`` under backpressure, quiet outputs in
reset, the credit bound, a credit count equal to the buffered and in-flight
outputs, no push into a full buffer, no output without an accepted emit or
marker, outputs in the order of their commands with the marker flags kept,
an empty accumulator after every marker and commit, and an empty accumulator
whenever the adjacent forward is used.

==========================  ======================================================
Test                        Content
==========================  ======================================================
``ccl-stats-random``        20,000 random commands, 8 labels (flop RAM), random
                            idle cycles and ``rec_ready`` high 70% of cycles,
                            one commit in ten with every field at its maximum
``ccl-stats-random-64``     the same with 64 labels, one macro row with its
                            upper address bit tied to 0
``ccl-stats-random-1024``   the same with 1,024 labels, the shipped RAM
``ccl-stats-forward``       a commit followed 1 to 9 slots later by a commit,
                            gather or emit of its label, the slots filled with
                            commands of another label or with idle cycles,
                            and two gathers back to back into one commit
``ccl-stats-reuse``         emit, then a fresh commit of the same label 1 to 9
                            slots later, then a read of it
``ccl-stats-stall``         6,000 dense commands with ``rec_ready`` low for up to
                            3,000 cycles at a time
``ccl-stats-extreme``       a full 4,096 x 4,096 frame of 16-bit pixels at 65,535
                            as one blob, and as two halves joined by a gather on
                            the last row, against the closed-form sums
``ccl-stats-throughput``    4,025 commands back to back with ``rec_ready`` high
``ccl-stats-reset``         12 resets of 1 to 8 cycles in mid-traffic, each
                            followed by a command in the first cycle after it
==========================  ======================================================

``make test-ccl-stats-throughput`` measured 1.000 commands a cycle and 6
cycles from an emit's acceptance to its record.

The unit alone, with ``LABELS`` 1,024, was synthesized by ``make synth
SYNTH_UNITS=csw_ccl_stats SYNTH_BUILDS=ccl`` on commit ``db1fe49`` at the slow corner and the
2,604 ps period: 24,624 cells and 48 ``fakeregfile_128x64`` macros, with a
worst slack of 511 ps, from the s2 label through its unbuffered 49-load
inverter to the s3 label. The other 193 of the 200 worst endpoints are the
macro address pins behind the same fanout, and every other path, the
read-modify-write adds among them, has more than 787 ps of slack. The unit
has not been laid out.
