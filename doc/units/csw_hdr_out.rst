csw_hdr_out design notes
========================

csw_hdr_out takes the result groups of csw_hdr_tnr and writes the output
frame. Each group of 8 words becomes one 256-bit beat, word l in bytes 4l to
4l + 3 with every byte strobed, and the beats of one 256-byte block of a row
go out as one INCR burst. The unit counts ghost, clipped and high-motion
words over everything it writes, and retires jobs in order, each after the
write response of its last burst. The retirement queue is the common
csw_write_retire, which csw_ccl_out also uses.

Only ``LANES`` 8 and ``AXI_DATA_WIDTH`` 256 are supported, which the checker
asserts.

Ports
-----

======================  ====  =====  ====================================================
Port                    Dir   Width  Use
======================  ====  =====  ====================================================
``job_push``            in    1      dispatch strobe, only while ``job_ready``
``job_out_base``        in    40     ``OUT``, a multiple of 256
``job_out_stride``      in    24     ``OUT_STRIDE``, a multiple of 256
``job_ready``           out   1      fewer than eight jobs are held
``res_*``               in    284    result groups and markers of csw_hdr_tnr
``res_ready``           out   1      registered, from the input skid buffer
``m_axi_aw*``           out   40     output bursts, ID 0
``m_axi_w*``            out   256    output beats, every byte strobed
``m_axi_b*``            in    2      write responses, ``bid`` is ignored
``retire_valid``        out   1      one cycle for each retiring job, in job order
``retire_read_error``   out   1      from the job's marker
``retire_write_error``  out   1      a write response of the job was not OKAY
``retire_ghost``        out   25     words with any of bits 26 to 24 set
``retire_clipped``      out   25     words with bit 27 set
``retire_motion``       out   25     words whose bits 31 to 28 are 15
======================  ====  =====  ====================================================

``res_row`` is not used, because the rows of a job arrive in order.

Job context
-----------

The current job's ``OUT`` and ``OUT_STRIDE`` are held in registers, and the
jobs pushed behind it wait in a seven-entry context FIFO. The job's marker
frees the registers, and in the same cycle they take the FIFO's head, or the
job being pushed when the FIFO is empty. A job pushed while the registers
are free goes straight into them, so it is ready for a group in the next
cycle. The unit holds at most eight jobs, and ``job_ready`` is the FIFO's
room gated with ``rst_n``. A job past its marker holds an entry of the
summary FIFO in csw_write_retire instead, and a marker is taken only while
that FIFO has room.

We keep the current job out of the FIFO because the FIFO's read multiplexer
in front of the 40-bit row base add was the unit's worst path in the whole
block. A depth that is not a power of two makes synthesis warn that the
FIFO's read can pass its end, which the wrapping pointers never do.

Addresses
---------

The row base register is loaded with ``OUT`` when a job enters the context
registers and steps by ``OUT_STRIDE`` after every group with ``res_last``, so
no multiplier is needed. A group is written at the row base plus 4 times its column. Every
row starts on a 256-byte boundary, so column bits 5:3 give the beat's place
in its block.

Bursts
------

Groups pass a two-entry skid buffer and then the intake, which takes one
group or marker a cycle. Each group goes into a 16-entry beat FIFO and joins
the open burst, a register with the burst's first address and its length.
The burst is closed by

* the last group of its 256-byte block (column mod 64 is 56),
* the last group of the row (``res_last``), or
* the job's marker, when a read error has cut the prefix inside a block.

A group that closes the burst does so in the cycle it is taken. A marker
that finds a burst open closes it and is taken one cycle later, because the
burst and the job end each take one retirement queue entry and the queue
takes one a cycle. A burst of a cut prefix can have any length from 1 to 8
beats.

A closed burst already has all of its beats in the beat FIFO. Its address
and length go into a four-entry address FIFO, whose head drives AW, and a
burst entry goes into the retirement queue in the same cycle. At the AW
handshake the length moves into a 16-entry length FIFO that paces the data
channel, so the first ``wvalid`` of a burst comes at least one cycle after
its ``awvalid``. ``wlast`` is raised when the beat index reaches the head
length, and is held low while the length FIFO is empty because its storage
is not reset. Every entry of the length FIFO still has a beat in the beat FIFO,
so the length FIFO never overflows and needs no ready of its own.

With no write backpressure the intake takes a group every cycle. The beat
FIFO holds the block being gathered and the block being sent, and the first
beat of a block leaves 2 cycles after the block closes.

Counts
------

The three tallies of a group (up to 8 each) are registered when the group is
taken and added to 25-bit totals one cycle later. The marker pushes the
totals plus the last group's tallies, with its read error flag, as the job's
summary into csw_write_retire, and clears the totals. A job without groups
(a bad descriptor, or a read error before the first group) therefore has
counts of 0 and no bursts.

Retirement
----------

csw_write_retire holds, in issue order, a burst entry for every closed burst
and a job-end entry for every marker, 32 entries in all. A burst enters at
its close, before its address goes out, and leaves with its write response,
so at most 32 bursts are outstanding. ``bready`` is high while the head is a
burst entry. A response other than OKAY sets the write error of the job that
retires next, which is the job that owns the burst. The flag is cleared at
each retirement, so later jobs are not affected, and the job's other bursts
still go out. A job-end entry at the head retires the job in that cycle, and
``retire_*`` follow from registers one cycle later. A job that wrote nothing
retires as soon as the job ahead of it has retired.

Reset
-----

Every valid bit, FIFO, the open burst, the context valid bit, the beat index,
the tallies and totals, the write error flag and the retirement valid are
reset. ``job_ready``, ``res_ready``, ``awvalid``, ``wvalid``, ``bready`` and
``retire_valid`` are gated with ``rst_n``, so they are low in every cycle in
which ``rst_n`` is low, and ``job_ready`` and ``res_ready`` are high in the
first cycle after it rises.

Verification
------------

The unit testbench (``dv/units/hdr_out``) pushes job contexts and drives
result groups and markers with random gaps. Jobs have random widths (16 to
640 pixels, multiples of 16), heights (1 to 5), 40-bit bases and strides,
and random words with the motion index forced to 15 on a quarter of them.
A behavioural write slave has random ``awready`` and ``wready``, and returns
responses in order after a random latency with random ``bvalid``, a chosen
share of them SLVERR. The expected bursts, beats and counts are computed in
the testbench from the frame geometry. It checks

* every burst's fields, address, length and the 256-byte rule,
* every beat's data, strobes and ``wlast``,
* ``awvalid`` no later than the first ``wvalid`` of each burst,
* every retirement's order, counts, read error and write error, with all of
  the job's responses taken first,
* nothing written after the last retirement.

The bound checker (``dv/hdr/checkers/csw_hdr_out_checker.sv``) asserts a
held ``res`` handshake, stable AW and W under backpressure, quiet outputs in
reset, no burst past 256 bytes, the first ``wvalid`` of a burst no earlier
than its ``awvalid``, ``wlast`` on the last beat of the AW length, at most
32 bursts outstanding, no B without an outstanding burst, no overflow of any
FIFO, no marker with an open burst, and retirement only after the responses
to every burst closed before the job's marker. csw_write_retire, csw_fifo and
csw_skid carry their own checkers.

=====================  =============================================================
Test                   Content
=====================  =============================================================
``hdr-out-random``     a 16 x 1 frame, a 4,096-pixel row, a prefix of one group, an
                       empty job, rows of 80 pixels, a prefix ending in the middle of
                       a burst, then 60 random jobs with 10% empty and 20% cut by a
                       read error, 5% write errors
``hdr-out-rate``       4 jobs of 1,024 x 8, a group offered every cycle, memory always
                       ready, 120 cycles of write latency
``hdr-out-reset``      random jobs under random traffic, reset for 1 to 5 cycles six
                       times, a job pushed at the first edge after each reset and its
                       first group offered one cycle later, then more jobs
``hdr-out-errors``     200 short jobs, 40% cut, about one empty job in three between
                       them, write errors on 30% of the bursts
``hdr-out-backlog``    12 random jobs at full rate with 500 to 600 cycles of write
                       latency, which fills the retirement queue
``hdr-out-handover``   80 random jobs, each pushed 1 to 4 cycles after the marker of
                       the job before is taken, groups always offered and the memory
                       always ready
=====================  =============================================================

=============================  ===========================================  ==============
Measurement                    Result                                       Target
=============================  ===========================================  ==============
``make test-hdr-out-rate``     4,096 beats in 4,099 cycles (0.999 beats a   1 beat a cycle
                               cycle), no group refused
``make test-hdr-out-backlog``  at most 32 bursts outstanding                32
=============================  ===========================================  ==============

The random, reset and errors tests also passed at seeds 1 to 8, run by
hand with the same files. We also ran the tests against copies of the RTL
with four planted faults,
and each failed: a 33-entry retirement queue (``hdr-out-backlog``), and
``bready`` held high, the high-motion compare against 14 and a block end
only in odd blocks (``hdr-out-random``).
``hdr-out-handover`` pushes every job into an empty context FIFO, so each
job goes straight into the context registers. A probe bound to the unit for
one run (not part of ``make test``) counted 16 of its 80 jobs pushed in the
cycle in which the marker before them freed the registers and 64 pushed
while the registers were free. The first group of such a job reaches the
intake two cycles after its push at the earliest, so no test has a group in
the cycle right after a push that went straight into the registers.

With the job context in registers (commit ``28ce1b5``), the other five
unit tests and the top-level HDR tests ``hdr-smoke``, ``hdr-random``,
``hdr-mixed``, ``hdr-widths``, ``hdr-measure-e2``, ``hdr-measure-e3t`` and
``hdr-measure-e4t`` passed, with the rate and backlog results in the table
unchanged, and ``make mutants MUTANTS="M73 M74 M75 M76 M77"`` killed the
four rows of the unit and proved M77 equivalent again. The other seeds and
the four planted faults above were not run again.

To show that the context registers change nothing at the ports, we also ran
the unit testbench by hand on a wrapper that holds this RTL and that of
commit ``94a91df`` side by side, on the same inputs, and compares every
output of the two in every cycle. The six modes on their own seeds, and
the random, reset, errors and handover modes once more on seeds 7 to 10
(one seed each), gave no difference. A row base step planted wrong in a
copy of the new RTL made 188 cycles differ. The wrapper is not part of
``make test``.

Timing
------

``make synth SYNTH_UNITS=csw_hdr_out SYNTH_BUILDS=hdr`` on commit ``28ce1b5``
gave 23,538 cells and a worst setup slack of 1,155 ps at 2,604 ps, before
placement, on a path from ``job_push`` into the context FIFO. The beat FIFO
is 4,096 bits of flops.

In ``make synth-hdr`` on commit ``94a91df``, with the current job read from
the head of an eight-entry FIFO, the unit's worst path ran from the FIFO's
head pointer through its read multiplexer and the 40-bit row base add into
``row_base_reg``, at -17.1 ps, and other whole-block runs had put it as low
as -432 ps. On commit ``28ce1b5`` the same target placed no endpoint of the
unit among its 200 worst, the last of which had 203 ps. Timed again by
hand from that run's netlist with the same constraints (no make target),
the unit's worst path is the
row base add from ``row_base_reg`` to itself, at 317 ps. The unit has not
been laid out.
