Coswig-HDR microarchitecture
============================

Coswig-HDR is five units in one pipeline. The register unit dispatches jobs
and holds the parameter sets, the fetch unit reads the frames into a landing
ring and presents groups of 8 pixels, the merge linearizes and blends the
exposures, the denoise unit measures motion over a 3x3 window and blends with
the previous frame, and the output unit writes the words and retires each
job. Everything moves with valid/ready, one group of one row a cycle, in job
order. What the ports show is in the HDR interface specification; this note
fixes the interfaces between the units. Each unit has a note of its own under
``doc/units``.

.. code-block:: text

                 +--------------+  job context, parameter sets
   s_axil ------>| csw_hdr_regs |----------------------------------+--> irq
                 +--------------+                                  |
                        ^ retire                                   v
   m_axi AR/R --> csw_hdr_fetch --grp--> csw_hdr_merge --mrg--> csw_hdr_tnr
                  (landing ring)                                   |
                                                                  res
                                                                   v
                                              m_axi AW/W/B <-- csw_hdr_out

Jobs and context
----------------

A job is dispatched when the register unit has a checked candidate, a free
completion entry, and both ``fetch_job_ready`` and ``out_job_ready`` are
high. A candidate with ``BARRIER`` also waits until no earlier job is in
flight. At dispatch ``job_push`` is high for one cycle with every
``job_*`` field valid; ``job_bad`` marks a descriptor that failed its
checks. The fetch and output units keep the fields they need in a context
FIFO of 8 entries each, popped at the job's marker. The merge and the
denoise take everything from the groups, because two jobs can be in their
pipelines at once (a job's tail in the denoise drain while the next job's
head is in the merge).

The parameter sets leave the register unit as one packed bus,
``param_sets``, set s at bits ``[s * 780 +: 780]`` with the field offsets of
``csw_hdr_defs.vh``. A set does not change while any pushed job names it,
so the merge and the denoise select fields by the group's ``set`` index at
the stage that uses them.

``retire_valid`` is a one-cycle pulse per job in job order, with the job's
read and write error and its three counts. The register unit always accepts
it, because the completion entry was reserved at dispatch.

Streams
-------

Every stream follows the usual rules: ``valid`` never waits for ``ready``,
and once raised it stays high with its fields stable until ``ready`` is
seen. Each job, bad or good, ends with exactly one marker item, which has
``marker`` set and carries no pixels. ``read_error`` is meaningful only on a
marker.

``grp`` (fetch to merge), one group of a row:

=================  ======================  ===============================================
Field              Width                   Contents
=================  ======================  ===============================================
``grp_raw``        4 x 8 x 16              raw value of exposure i, lane l at bits
                                           ``[(8i + l) * 16 +: 16]``, masked to the format;
                                           exposures at or above E are 0
``grp_prev``       8 x 24                  previous value p of lane l at ``[24l +: 24]``,
                                           0 without temporal denoise
``grp_row``        12                      row y
``grp_column``     12                      column of lane 0, a multiple of 8
``grp_first``      1                       first group of its row
``grp_last``       1                       last group of its row
``grp_exposures``  3                       E of the job (also on the marker)
``grp_temporal``   1                       temporal denoise of the job (also on the marker)
``grp_policy``     1                       ghost policy of the job (also on the marker)
``grp_set``        2                       parameter set of the job (also on the marker)
=================  ======================  ===============================================

On a marker, ``grp_row``, ``grp_column``, ``grp_raw`` and ``grp_prev`` are
0, and the job fields are those pushed, also for a bad descriptor.

``mrg`` (merge to denoise) carries the merged value of lane l at
``mrg_value[24l +: 24]``, its flags at ``mrg_flags[4l +: 4]`` (bits 0 to 2
the ghost bits of pairs 0 to 2, bit 3 clipped), ``mrg_prev`` passed through,
and the row, column, first, last, temporal and set fields of the group. On
a marker, ``mrg_value`` and ``mrg_flags`` carry no meaning.

``res`` (denoise to output) carries the 8 output words at
``res_words[32l +: 32]``, the row, the column and ``res_last``, the last
group of the row. A job's result groups come in raster order. After a read
error they are the prefix that the specification gives and nothing more.

Fetch
-----

The fetch unit reads the job's streams in slices of up to 128 pixels of a
row: one burst per exposure and, with temporal denoise, one burst per half
of the slice that holds pixels. Bursts land in a ring of 64 slots of 256
bytes in issue order, slot n in bank ``n mod 8`` and each bank a 1R1W RAM of
64 x 256 bits behind ``csw_ram_1r1w``. A slice takes one slot per burst
that it issues, in consecutive slots, so the 1 to 6 bursts of a slice sit in
distinct banks and a group reads each of its streams from a different bank
in the same cycle. Slots are freed in order, in the cycle after the slice's
last group is read, and the ring is shared by every job alike.

A slice is issued only when the ring has a slot for each of its bursts and
fewer than 32 bursts are outstanding. Issue is paced to the denoise unit's
intake: the first burst of a slice of n pixels goes out no sooner than
n / 8 cycles after the first burst of the slice before, n / 8 + 1 cycles
when the slice starts a row (the spare cycle at each row end), and
n / 8 + W / 8 + 3 cycles when it starts a job, W being the width of the job
of the slice before (its marker and last-row drain). A job that reads faster
than its lanes consume (E = 1 or 2 without denoise) therefore does not fill
the ring ahead of them and delay its completion. The spacing is counted
between the AR handshakes of the two first bursts, and n is the pixel count
of the later slice. The limit of 32 outstanding bursts is checked burst
by burst, and a burst counts from its load into the AR register. The next
job's reads start once the job before has issued its last slice.

A group is presented when every burst that it reads has landed. A raw slot
gives one beat every two groups, a previous-frame slot one beat a group. A
burst with a failed beat marks its slot. The first group that reads a
marked slot ends the job's groups. The job's remaining slices are freed as
they land, and the flagged marker follows once the last of them has been
freed, so no data of the job is left in the ring when the next job's groups
start.

Merge
-----

The merge is a pipeline of 8 identical lanes with no state across groups.
Its stages follow the arithmetic of the specification: linearize (subtract,
16 x 20 multiply, round and clamp) and knee (subtract, 16 x 16 multiply,
clamp) side by side, then the three pair blends in turn, each a subtract,
the ghost compare, a 25 x 9 multiply and the rounding add. Pairs at or
above E - 1 pass ``acc`` through with their ghost bit at 0, so E = 1 gives
``s_0``. Every multiply and every add of 24 bits or
more has a stage of its own at 384 MHz.

Denoise
-------

The denoise unit emits row y - 1 while row y arrives, and the job's last
row in a drain pass after the marker. Three line buffers sit behind
``csw_ram_1r1w``: q of the two rows above the incoming one (two buffers of
512 x 64 bits) and the centre row's ``acc``, ``p`` and flags (512 x 416
bits). Each is read and written once a cycle at one column group. A
centre-row group is emitted when the incoming group to its lower right
arrives, so the unit runs at one group a cycle with one spare cycle at the
end of each row. Row 0 is written to both q buffers, which repeats the top
edge, and the drain uses the last row's q again for the bottom edge. The
next job's first row enters after the drain. After a flagged marker the
drain is skipped, which leaves exactly the prefix of the specification.

The unit takes backpressure with credits: a step that will emit reserves one
of 12 entries of a result FIFO when it is issued, and the pipeline behind
the issue never stalls. A result group leaves 10 cycles after the incoming
group that releases it is taken, and the last group of a row 11 cycles
after. After a marker without a read error the drain issues NG steps and one
spare step, so the next job's first group is taken NG + 2 cycles after the
marker.

Output
------

The output unit packs each result group into one beat, gathers the beats of
a burst (up to 8, one 256-byte block of a row) and issues its address once
the burst is complete: at its 256-byte boundary, at the row's last group, or
at the marker of a job cut by a read error. Up to 32 bursts are
outstanding. Bursts and job ends enter one retirement queue in issue order;
a burst leaves it with its write response, and a job end at its head
retires the job with its counts and errors.

RAMs
----

==================  ==========================  ==================================
Array               Depth x width               Ports
==================  ==========================  ==================================
landing ring        8 banks of 64 x 256         one read and one write a cycle each
q rows              2 x 512 x 64                one read and one write a cycle each
centre row          512 x 416                   one read and one write a cycle
==================  ==========================  ==================================

Each array is above 4,096 bits, so the wrapper builds it from
``fakeregfile_128x64`` macros: 4 per landing bank, 4 per q row and 28 for
the centre row, 68 in all.
