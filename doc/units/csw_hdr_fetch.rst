csw_hdr_fetch design notes
==========================

csw_hdr_fetch reads the exposures and the previous frame of each job in
slices of up to 128 pixels of one row, lands the read data in a ring of 64
burst slots, and hands csw_hdr_merge one group of 8 pixels a cycle. The issue
side and the group side walk the same slices of the same jobs in the same
order, and they meet only at the ring: the issue side allocates slots, the
landing side marks them landed, and the group side reads and frees them. No
queue of slice records sits between them. The RTL is split into five files:

* ``csw_hdr_fetch``: the job context FIFO, the AXI read fields and the
  three parts below.
* ``csw_hdr_fetch_issue``: the slice walk, burst addresses, pacing and the
  read address register.
* ``csw_hdr_fetch_ring``: slot pointers, the landing register, the landed
  and failed bits, and the eight RAM banks.
* ``csw_hdr_fetch_group``: the group walk, bank reads, read error cut, the
  read pipeline and the output buffer.
* ``csw_hdr_fetch_shape``: the shape of a slice (row end, raw beats,
  previous-frame halves and bursts), used by both the issue and group sides
  so that they always agree on it.

Ports
-----

The ports are those of ``u_fetch`` in csw_hdr. Widths are for the shipped
build.

=====================  ====  =====  ===============================================
Port                   Dir   Width  Use
=====================  ====  =====  ===============================================
``job_push``           in    1      dispatch strobe, only while ``job_ready``
``job_bad``            in    1      the descriptor failed its checks
``job_exposures`` to   in    3..40  descriptor fields of the job
``job_out_stride``
``job_ready``          out   1      the context FIFO has room, gated with ``rst_n``
``m_axi_ar*``          out   40     read bursts, ID 0, INCR, 32-byte beats,
                                    ``arcache`` 4'b0011, ``arprot`` and ``arqos`` 0
``m_axi_r*``           in    256    read data, ``rid`` is ignored
``m_axi_rready``       out   1      equal to ``rst_n``
``grp_valid/ready``    both  1      group stream to csw_hdr_merge
``grp_raw``            out   512    raw values, exposure i lane l at
                                    ``[(8i + l) * 16 +: 16]``
``grp_prev``           out   192    previous values, lane l at ``[24l +: 24]``
``grp_row``,           out   12     row and column of lane 0, 0 on a marker
``grp_column``
``grp_first``,         out   1      first and last group of the row
``grp_last``
``grp_exposures`` to   out   1..3   the job's E, temporal flag, ghost policy and
``grp_set``                         set, on every group and on the marker
``grp_marker``,        out   1      end of job, with the read error flag
``grp_read_error``
=====================  ====  =====  ===============================================

``MAX_WIDTH``, ``MAX_HEIGHT`` and ``PARAM_SETS`` are not used. Coordinates
are 12 bits wide and the slice index 5 bits, so the unit serves widths and
heights up to 4,096. ``LANES`` must be 8, ``AXI_DATA_WIDTH`` 256 and
``EXPOSURES`` at most 4, because a slice of 6 bursts must fit in the 8
banks.

Job context
-----------

A pushed job is written to one of 8 context entries. The entries have one
write pointer and two read pointers: the issue pointer moves on when the
issue side has loaded the job's last burst (at once for a bad job), and the
group pointer moves on at the job's marker. ``job_ready`` counts entries up
to the group pointer, so an entry is never rewritten while either side still
needs it. The group side sends a marker only when the issue pointer is past
the job. This matters for a bad job alone, whose marker could otherwise leave
before the issue side has passed it and let a new push overwrite the entry
that the issue side is about to read.

Only bits 39 to 8 of the bases and bits 23 to 8 of the strides are kept, as
256-byte block numbers, because the register unit rejects any base or stride
that is not a multiple of 256.

Issue
-----

The issue side walks a good job's slices in raster order. Per slice it loads
the bursts into the read address register in stream order, one a cycle while
the register is free: exposure 0 to E - 1, then, with temporal denoise, the
previous-frame burst of the first half and, when the slice holds more than 64
pixels, the second half. A slice of n pixels has E + (0, 1 or 2) bursts.

==================  ==============================  ==================
Burst               Address                         Beats
==================  ==============================  ==================
exposure i          ``EXP_i + y * RAW_STRIDE +      n / 16
                    2 * x0``
previous, half 0    ``PREV + y * OUT_STRIDE +       min(n, 64) / 8
                    4 * x0``
previous, half 1    the half 0 address plus 256     (n - 64) / 8
==================  ==============================  ==================

Row addresses are kept per stream in block units and advance by the stride
at the end of each row, so the only adds are one 32-bit stride add a row per
stream and one add of the slice index into a row address per burst. The
first burst of a slice is loaded only when all three hold:

* the ring has a free slot for every burst of the slice;
* fewer than 32 bursts are outstanding;
* the slice is paced.

Every later burst of the slice needs only fewer than 32 outstanding bursts.
A burst counts as outstanding from its load into the address register to its
last R beat, so the count at the port is never higher.

The slice's burst count, lengths, row end flag and pacing target are held
in registers that are loaded with the walk, from the job fields at a job
start and from the next slice's remaining width when the last burst of a
slice is loaded. The ring's free count is a register too. The start
conditions therefore compare flops, and the issue side never waits on the
ring's pointers.

Pacing. The first burst of a slice of n pixels is handed over no sooner than
n / 8 cycles after the handover of the first burst of the slice before. The
spacing is one cycle longer when the slice starts a row, and when it starts
a job it is longer again by ``W / 8 + 2`` cycles, W being the width of the
job of the slice before. A 10-bit gap counter starts at the handover,
holds at 0 while a first burst waits in the register and stops at 1,023.
The register adds a cycle, so a first burst is loaded when the gap reaches
the spacing less one.

The extra cycle at a row start matches the spare cycle that the denoise
unit spends at the end of every row. A job that reads faster than the lanes
take its groups (E = 1 or 2 without denoise) then issues a row in
``WIDTH / 8 + 1`` cycles, the rate at which its groups leave. With n / 8
alone, the ring gained a group of backlog per row, and a 1,024 x 256 job
completed 560 cycles after its last read beat instead of 306
(``make test-hdr-measure-latency``).

The wait at a job start covers the marker and the drain that the denoise
unit runs after it, so a job pushed right behind another does not start
with that drain as backlog in the ring. A job cut by a read error has no
drain, and the job after it then starts its reads a little late.

Pacing counts issue, not the groups that leave. A job that runs at the
read port (E = 3 or 4 with denoise) leaves its groups well behind its
issue, and an E = 1 or 2 job without denoise pushed right behind it keeps
that lag as backlog in the ring. In a top-level run with a copy of the
testbench that pushed an E = 4 job with denoise (1,024 x 8) and then two
E = 1 or two E = 2 jobs of 1,024 x 256 back to back, the two later jobs
completed 463 to 472 cycles after their last read beat, against 400.

Landing ring
------------

Slot s is entry range ``(s div 8) * 8`` to ``(s div 8) * 8 + 7`` of bank
``s mod 8``, one entry per beat, and each bank is a ``csw_ram_1r1w`` of
64 x 256 bits. Slots are allocated one per burst at its load, in order, and a
slice takes consecutive slots, so its bursts sit in distinct banks. The ring
has a 7-bit allocation pointer and a 7-bit free pointer.

Read data land in issue order. Each taken beat is registered with its slot
and beat number and written to its bank in the next cycle, one beat a cycle.
The slot's landed bit is set with the write of its last beat, and its failed
bit with the write of any beat whose ``rresp`` is not OKAY. Both bits are
cleared when the slot is freed. ``m_axi_rready`` is high whenever ``rst_n``
is, because every burst on the bus owns its slot.

The ring keeps a 7-bit count of free slots beside the two pointers. It
drops by one at each allocation and rises by the freed count, and the
checker holds it equal to 64 less the slots in use. The group side hands
a free to the ring one cycle after it reads the slice's last group, as a
registered strobe and count. The free pointer and the clears of the landed
and failed bits therefore start from flops. A slot stays in use for that
one cycle longer, which matters only when the ring is full.

Groups
------

The group side keeps its own copy of the slice walk, a group index within
the slice and its own head slot, which moves on at once when the slice's
last group is read, so the next slice can be read in the next cycle while
the ring's free pointer is still a cycle behind. The slice has landed once
the landed bit of its last slot is set, because bursts land in slot order
and a slot that is not yet allocated reads as not landed. A group is then
read when the output buffer has a credit. The stream in bank b is
``(b - head) mod 8``, so every bank reads at most one entry:

* a raw stream reads beat g div 2 of its slot, and lanes 0 to 7 are bits
  0 to 127 or 128 to 255 of the beat by the parity of g;
* the previous-frame stream of the group's half (g div 8) reads beat
  g mod 8, and lane l is bits ``32l`` to ``32l + 23``.

Raw values are masked to the format width, and exposures at or above E and
the previous values of a job without temporal denoise are 0. The slice's
slots are freed in the cycle after the read of its last group.

The walk also loads four 64-bit slot masks with each slice: its last slot,
its raw slots, and the slot of each previous-frame half. The landed check
and the failed check are AND-OR trees of these masks with the landed and
failed bits, so no 64-way multiplexer indexed by the head sits in front of
the read decision. The masks of the next slice are computed from the head
and shape registers, in parallel with the current slice's checks.

==========  ==========================================================
Edge        Event, counted from the edge that takes the slice's last R beat
==========  ==========================================================
0           beat in the landing register
1           beat written, landed bit set
2           bank reads of the slice's first group
3           read data registered by the RAM wrapper
4           group in the output buffer, ``grp_valid`` rises
5           first edge at which the group can be taken
==========  ==========================================================

The output buffer is a 4-entry ``csw_fifo``. A read is issued while the
buffer count plus the two reads in flight is below 4, so the buffer never
overflows and no path runs from ``grp_ready`` to the bank read enables.
With ``grp_ready`` high this sustains one group a cycle.

Read errors and markers
-----------------------

A group reads every raw slot of its slice and, with temporal denoise, the
previous-frame slot of its half. The first group of a job that reads a slot
with the failed bit set is not read. The job's error flag is set, and from
then on each of the job's slices is freed as soon as it has landed, without a
group. After the job's last slice the marker is sent with
``grp_read_error`` set. The marker therefore leaves only when every read of
the job has landed, which also means the ring holds nothing of the job when
the next job's groups start.

A bad job issues nothing. The group side takes it from the context FIFO and
sends its marker, with ``grp_read_error`` low, as soon as the issue side is
past it. Markers carry the job's E, temporal flag, policy and set as pushed,
and row and column 0.

Jobs with different stream mixes share the ring with no special case,
because the issue and group walks take the mix from each job's own context.

Reset
-----

Every pointer, counter, valid bit and landed or failed bit is reset. RAM
contents, the context entries and the data registers are not, because
nothing is read from them before it is written. ``job_ready``,
``m_axi_arvalid``, ``m_axi_rready`` and ``grp_valid`` are gated with
``rst_n``.

Storage
-------

==================  ================  =========================================
Array               Depth x width     Wrapper and use
==================  ================  =========================================
landing ring        8 x 64 x 256      ``csw_ram_1r1w`` per bank, 4 macros each
context FIFO        8 x 235           flops
output buffer       4 x 739           ``csw_fifo``
slot bits           2 x 64            flops, landed and failed
slice slot masks    4 x 64            flops, last, raw and two previous halves
==================  ================  =========================================

Verification
------------

The bound checker (``csw_hdr_fetch_checker``) asserts:

* quiet outputs in reset and ``m_axi_rready`` high out of reset;
* the group and read address handshakes held while valid, and no push
  while ``job_ready`` is low;
* the fixed AR fields, no burst over 8 beats or across 256 bytes, and at
  most 32 bursts outstanding at the port;
* slots allocated one at a time in order and freed in order, never more than
  64 in use, no free past the allocation and no free of a slot that has not
  landed;
* the ring's free count equal to 64 less the slots in use;
* every slice allocated as one run of 1 to 8 consecutive slots;
* every bank read from a slot that is in use and has landed;
* at most 8 jobs in the context FIFO and no push into a full output
  buffer.

It also has a cover point for all 64 slots in use while a slice waits to
issue.

The unit testbench (``tb_hdr_fetch``) runs the unit against a behavioural
read slave with random ``arready``, random latency and random ``rvalid``
gaps that do not wait for ``rready``. Memory is a hash of the address. The
testbench builds the expected read list and the expected groups and markers
of every job from the descriptor and the memory image, and it checks each
AR against the list and against its frame row, each landing write against
bank n mod 8 and entry ``((n mod 64) div 8) * 8 + beat`` for the n-th burst
since reset, the spacing of slice starts against the pacing rule, and each group and
marker field by field. Every test has a cycle watchdog and starts every
state bit of the unit at a random value.

=========================  ==============================================================
Test                       Contents
=========================  ==============================================================
``hdr-fetch-mix``          every E from 1 to 4 with and without temporal denoise, random
                           widths up to 640 and heights up to 3
``hdr-fetch-widths``       every width mod 128 from 16 to 112, alone and after full
                           slices, with and without temporal denoise, and widths 16,
                           48, 1,040 and 4,000 with it for E = 1 and 4
``hdr-fetch-switch``       E = 1 without denoise and E = 4 with it back to back in both
                           orders, with bad jobs between
``hdr-fetch-bad``          bad descriptors between random good jobs, and two at the end
``hdr-fetch-error``        failed beats at random, at the first and last beat of the
                           frame and at the first and last beat of a row
``hdr-fetch-reset``        six resets of 1 to 3 cycles in mid-traffic, a push in the first
                           cycle after each
``hdr-fetch-full``         ``grp_ready`` held low for 3,000 cycles, the ring must reach
                           64 slots
``hdr-fetch-rate``         E = 1 and 2 without denoise, E = 3 and 4 with it, 1,024 x 32,
                           read latency 120, no backpressure
``hdr-fetch-rate-253``     the same at a read latency of 253
``hdr-fetch-random``       120 random jobs with bad descriptors and read errors
``hdr-fetch-fast``         the same mix at a read latency of 0 to 3 cycles with no AR or
                           R stalls, so freed slots are refilled at once
``hdr-fetch-rows``         E = 1 and 2 without denoise at 1,024 x 96 and 256 x 96, E = 3
                           with it and 16 x 200, pushed one at a time, then nine jobs
                           without denoise of widths 48 to 4,000 back to back, read
                           latency 120, ``grp_ready`` driven as the denoise unit drives
                           it, and a limit of 40 cycles from a job's last R beat to its
                           marker
``hdr-fetch-follow``       E = 4 with denoise, 224 x 5, cut at the first previous-frame
                           burst of row 2, then 20 rounds of two jobs cut by read errors
                           and a clean job of 2 rows behind them
=========================  ==============================================================

Results
-------

All thirteen tests pass. The rates below are from the first AR handshake of the
job to its marker (``pixels``) and from its first to its last group
(``groups``), measured by ``make test-hdr-fetch-rate`` and
``make test-hdr-fetch-rate-253``. They cover the fetch unit alone and are not
the block's end-to-end targets, which the top-level tests measure.

===========================  ============  ============  ===============
Job (1,024 x 32)             Latency 120   Latency 253   Groups a cycle
===========================  ============  ============  ===============
E = 1, no denoise            7.69          7.46          0.992
E = 2, no denoise            7.68          7.32          0.992
E = 3, temporal denoise      3.16          3.04          0.401
E = 4, temporal denoise      2.63          2.54          0.334
===========================  ============  ============  ===============

The group rates are at latency 120. E = 3 and 4 with denoise run at the read
port, 40 and 48 beats for 16 groups. In every test, the first group of a
slice that waited for its data could first be taken at the fifth edge after
the edge that took its last R beat, as in the table above, and the closest
slice starts were exactly as far apart as the pacing rule allows. E = 1 and
2 give 128 groups in 129 cycles a row, because of the spare cycle.

In ``hdr-fetch-rows`` the delay from a job's last R beat to its marker was
22 cycles for every job alone except the 16-pixel one (8): the last slice's
16 groups, the five edges from its last beat to its first group, and the
row's spare cycle. Back to back it was 22 to 34 cycles. The limit of 40
leaves about one slice more, and a backlog that grows by a group a row
passes it after about 18 rows. Without the row-start cycle the RTL gave
116 cycles for the jobs alone. With the row-start cycle but without the
wait at a job start it gave 151 to 450 cycles for the jobs back to back.
Both were run with copies of the testbench whose spacing check matched
that RTL. All three versions pass ``hdr-fetch-follow``.

At latency 253 one burst holds its count for about 262 cycles for 8 beats,
so 32 outstanding bursts keep the port about 97% busy. This is why E = 2
drops to 7.32 pixels a cycle there.

Synthesis of the unit alone at the slow corner
(``make synth SYNTH_UNITS=csw_hdr_fetch SYNTH_BUILDS=hdr``) on commit
``cd292f9`` meets 384 MHz with a worst slack of 700 ps in 33,042 cells and
32 macros. The worst path runs from the landing register's slot number to
the landed and failed bits.

The whole block (``make synth-hdr``, 2,604 ps at the slow corner) gave the
figures below. On ``d64ffee`` every one of the 200 worst endpoints was in
the fetch unit, on paths from the group walk's remaining width through the
landed check and the free count compare to the landed and failed bits. The
slot masks took the group side's last path out of the 200 worst endpoints.
On ``cd292f9`` the fetch unit's worst endpoint among them is the issue
side's previous-frame row register, from the ``m_axi_arready`` input, at
348 ps.

=========  ===========  ==========  =======  ======  ==================================
Commit     Worst slack  Total neg.  Cells    Macros  Worst path
           (ps)         slack (ps)
=========  ===========  ==========  =======  ======  ==================================
d64ffee    -47.7        -147.5      215,830  68      ``u_fetch.u_group.remaining_reg``
                                                     to ``u_fetch.u_ring.landed_reg``
0f4b534    296.2        0           216,394  68      ``u_fetch.u_group.head_reg`` to
                                                     ``u_fetch.u_group.last_slot_reg``
cd292f9    201.6        0           219,514  68      ``u_merge.shift_reg`` to a merge
                                                     pair's ``threshold_reg``
=========  ===========  ==========  =======  ======  ==================================

The registered slice shapes, the delayed free and the slot masks were
compared with copies of the RTL before them (commit ``6bd9af0``), run
under the same testbench and seeds. In ``hdr-fetch-rate`` and
``hdr-fetch-rows`` every measurement was the same except the peak slots in
use, one higher (40 and 39). In ``hdr-fetch-fast``, whose ring fills, the
same 11,002 groups took 21,363 busy cycles against 21,354. The top-level
rates and the completion latency of 306 cycles did not change.

Five more seeds of the random, error and reset tests (401 to 405) and of the
mix, switch and bad tests (411 to 415), and six of the fast test (421 to
426), also passed, run by hand with the seed replaced in the make variable. The error test was also built and run
once under Verilator with ``--assert`` and passed.

After the pacing change, more seeds were run by hand with the seed replaced:
``hdr-fetch-follow`` with 401 to 412, ``hdr-fetch-error`` with 501 to 506 and
``hdr-fetch-random`` with 511 to 516. All passed. ``hdr-fetch-full`` was also
run once under Verilator for coverage data, and the ring cover point was hit.

After the timing change (``cd292f9``) all thirteen tests passed again, and
more seeds were run by hand with the seed replaced: ``hdr-fetch-random``
with 401 to 405, ``hdr-fetch-error`` with 501 to 505, ``hdr-fetch-reset``
with 601 to 603, ``hdr-fetch-fast`` with 421 to 425 and
``hdr-fetch-follow`` with 401 to 403. All passed. The Verilator runs were
not repeated on this RTL.

Not run: line and branch coverage, formal proofs and mutants of this unit. No test aims at addresses that wrap at 2^40.
