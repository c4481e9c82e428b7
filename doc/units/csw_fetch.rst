csw_fetch design notes
======================

csw_fetch reads each job's ROI over the AXI4 read channels and hands it to
csw_index as pixel groups. An address walker issues the row bursts, a second
walker on the read data side repeats the same walk to tag every beat with its
row and position, and a two-beat window packs each row into groups of
``LANES`` consecutive pixels. The RTL is split into ``csw_fetch`` (context
FIFOs, both walkers, the outstanding count and the error drain) and
``csw_fetch_align`` (the window, the pixel rotate and the output register).

Ports
-----

====================  ====  =========================  =============================================
Port                  Dir   Width                      Use
====================  ====  =========================  =============================================
``job_push``          in    1                          dispatch strobe, only while ``job_ready``
``job_empty``         in    1                          bad descriptor, the job is only a marker
``job_format``        in    2                          pixel format code
``job_src_base``      in    40                         ROI base address
``job_src_stride``    in    24                         row stride in bytes
``job_width``         in    16                         pixels a row
``job_height``        in    16                         rows
``job_ready``         out   1                          both context FIFOs have room
``m_axi_ar*``         out   addr 40                    read bursts, ID 0
``m_axi_r*``          in    ``AXI_DATA_WIDTH``         read data, ``rid`` is ignored
``grp_*``             out   ``LANES x 16`` pixels      pixel groups and the job's marker
``grp_ready``         in    1                          csw_index takes the group
====================  ====  =========================  =============================================

Job context
-----------

Each dispatched job goes into two FIFOs of depth 2 at once. The address
walker pops its FIFO when it starts the job, and the data walker pops its own
when it starts the job's beats, so the address side can run one or two jobs
ahead. ``job_ready`` is high while both FIFOs have room. The data side keeps
only the low address bits of the base and stride, which is all it needs to
find each row's first byte in its beat.

Address walker
--------------

The walker loads a job in two cycles (``IDLE`` pops, ``LOAD`` sets up the
first row) and then issues up to one burst a cycle in ``RUN``. For each row
it covers the beats from the one holding the row's first byte to the one
holding its last byte, and cuts a burst at every 256-byte boundary. The next
row's address is the previous one plus the stride, computed while the current
row is issued, so there is no idle cycle between rows. Bursts are INCR with
``ARSIZE`` the bus width, ``ARCACHE`` 4'b0011 and all other fields 0.

A burst is loaded into the address register only while fewer than 32 bursts
are counted outstanding. The count goes up when a burst is loaded, before
``arready``, and down with each ``rlast`` taken, so a burst waiting for
``arready`` counts as outstanding.

=========  ==========================================================
Cycle      Event, counted from the ``job_push`` cycle
=========  ==========================================================
0          job pushed into both context FIFOs
1          address walker pops the job (``IDLE``)
2          first row set up (``LOAD``)
3          first burst loaded
4          ``arvalid`` high with the first burst
=========  ==========================================================

Data walker and window
----------------------

The data walker counts beats per row and rows per job exactly as the address
walker counts them, so no burst table is kept. With every beat taken it
passes the window the row's first-byte offset (on the row's first beat), a
job-last flag and the job's format and width. The walker also spends two
cycles on each job start.

The window holds two beats, ``w0`` (the beat being unpacked) and ``w1``.
A pointer gives the next byte of the row in ``w0``. A group takes
``LANES`` pixels (``LANES`` bytes for 8-bit pixels, ``2 * LANES`` for
16-bit containers) from the pointer on, reading on into ``w1`` when it runs
past the end of ``w0``. The row's last group takes only the pixels left and
leaves the rest of its beat unused. The next row starts at its own offset in
its own first beat. Pixels are rotated out of the 2-beat window by the
pointer and masked to the format width. ``grp_column`` is a multiple of
``LANES`` and ``grp_row`` counts rows from 0 in every job.

=========  ==========================================================
Cycle      Event, counted from the beat's ``rvalid``/``rready`` cycle
=========  ==========================================================
0          beat taken, tagged by the data walker
1          beat in the window, group selected and rotated
2          group on ``grp_*`` (output register)
=========  ==========================================================

After a job's last group, its marker takes one output cycle of its own. An
empty job passes the window as a token and becomes a marker with no memory
access.

Buffering and rate
------------------

A beat is taken only when, after this cycle's group has left the window, no
whole group is left in ``w0`` and ``w1`` is free. Whole means, for 16-bit
containers, a pointer at 0, and for 8-bit pixels, a pointer in the first half
of the beat. This keeps at most one group of the job beyond the output
register once the last beat is in (two for 8-bit pixels), which bounds the
completion latency of spectral jobs, and still sustains one group a cycle
when csw_index is ready. Note that ``m_axi_rready`` therefore depends
combinationally on ``grp_ready``.

Read errors
-----------

A beat with ``RRESP`` other than OKAY enters the window as an error token.
Groups already whole in the window are sent, then the group cut by the error
(with its pixels from earlier beats valid, the low lanes only), then the
marker with ``grp_read_error`` set. The data walker then drops the rest of the
job's beats, with ``rready`` high, in one of two ways:

* If the address walker is still on the failed job, it abandons the job and
  the data walker drops beats until the outstanding count is zero.
* If the address walker has already finished the failed job, the data walker
  keeps walking the job to its last beat and drops every beat.

In both cases no burst is loaded from the error until the drain ends, so the
next job's first burst (when it had not been loaded before the error) follows
the failed job's last beat. A burst already waiting for ``arready`` when the
error comes stays valid, as AXI requires, and is drained in turn. A job
counter of two bits on each walker tells whether both are on the same job.
An error on the job's last beat needs no drain.

Verification
------------

The unit testbench (``dv/units/fetch``) runs both builds against a model of
the read walk and the grouping rules written from the interface
specification. It checks every burst (address, length, fields, the 256-byte
rule, at most 32 outstanding), every group (pixels, lanes, row, column) and
every marker, under random ``arready``, ``rvalid`` gaps, read latency and
``grp_ready``. The bound checker (``dv/checkers/csw_fetch_checker.sv``)
asserts stable payloads under backpressure, quiet outputs in reset, no context
FIFO overflow or underflow, the burst fields and boundary rule, the
outstanding limit, no burst loaded during a drain, the marker and lane mask
rules and the window fill order.

=======================  ==========================================================
Test                     Content
=======================  ==========================================================
``fetch-random-*``       220 jobs back to back and with gaps, every byte offset
                         for every format first, widths 1 to 700, strides from 0,
                         empty jobs, 15% of jobs with a read error
``fetch-error-*``        60 long jobs, 60% with a read error, half of them early,
                         so both drain paths run
``fetch-throughput-*``   256x256 12-bit aligned ROI, 120-cycle latency, ready
                         downstream: one group a cycle after the first row
``fetch-held-*``         64x64 12-bit ROI with ``grp_ready`` one cycle in eight:
                         at most two groups left after the last beat
``fetch-reset-*``        reset for 2 to 10 cycles with bursts in flight, then the
                         next job pushed in the first cycle after it and every
                         later job checked as above
``fetch-wide-*``         two-row jobs 65,535 pixels wide, as wide as the first
                         16-bit row that ends 2^17 bytes or more past its first
                         beat (65,522 large, 65,534 small), and one pixel
                         narrower, with 8- and 16-bit pixels at offset 0 and the
                         largest offset, the stride equal to the row's bytes,
                         and a 16-bit row 4 bytes into its beat
=======================  ==========================================================

On commit ``de8a7f8``, ``make test-fetch-throughput-large`` and
``test-fetch-throughput-small`` measured 1.0 groups a cycle on the throughput
ROI (16 and 4 pixels a cycle from the first to the last beat taken). In
``test-fetch-held-large`` and ``test-fetch-held-small`` two groups were left
after the last beat, the last one 16 cycles later. Commit ``746bef6``, before
the row counts were widened, gave the same figures.
