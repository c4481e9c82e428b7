csw_ccl_out design notes
========================

csw_ccl_out takes the blob records of csw_ccl_stats, applies the minimum-area
filter and the capacity, counts found, written and filtered blobs, and writes
every written record as two 256-bit beats. Consecutive records of a job are
gathered into INCR bursts of up to four records that never cross a 256-byte
boundary. Jobs retire in order, each after the write response of its last
burst, and report their counts and flags on ``retire_*``.

The unit is ``csw_ccl_out`` with the common retirement queue
``csw_write_retire``, which csw_hdr_out also uses. Only ``AXI_DATA_WIDTH``
256 is supported, which its checker asserts.

Ports
-----

=========================  ====  =====  ================================================
Port                       Dir   Width  Use
=========================  ====  =====  ================================================
``job_push``               in    1      dispatch strobe, only while ``job_ready``
``job_dst_base``           in    40     output base, 64-byte aligned
``job_min_area``           in    25     smallest area kept
``job_capacity``           in    24     records the output region holds
``job_ready``              out   1      fewer than 8 jobs between push and retirement
``rec_*``                  in    332    records and markers of csw_ccl_stats
``rec_ready``              out   1      registered, from the input skid buffer
``m_axi_aw*``              out   40     record bursts, ID 0
``m_axi_w*``               out   256    record beats, every byte strobed
``m_axi_b*``               in    2      write responses, ``bid`` is ignored
``retire_*``               out   77     one cycle for each retiring job, in job order
=========================  ====  =====  ================================================

Job context
-----------

A pushed job's base, minimum area and capacity wait in an eight-entry
context FIFO. The record intake reads the head and the job's marker pops it.
A separate count of jobs from push to retirement drives ``job_ready``, so at
most eight jobs are in the unit, as if the context were held until
retirement.

Filter and counts
-----------------

Records pass a two-entry skid buffer and then the intake, which takes one
record or marker a cycle. For each record of the job:

* ``FOUND`` counts up.
* A record whose area is below the minimum area counts as ``FILTERED``.
* Any other record is written while ``WRITTEN`` is below the capacity and
  counts as ``WRITTEN``. Otherwise it is dropped and sets the capacity flag.

Record k of the job goes to ``DST + 64 * k``, from an address register that
is loaded from the context at the job's first written record and steps by
64. The marker copies the counts, the capacity flag and its own read error
and label overflow flags into an eight-entry summary FIFO, and clears the
counts for the next job.

Bursts
------

Written records enter a four-entry record FIFO and join the open burst, a
register that holds the first address and the number of records. The open
burst closes when

* its last record fills the 256-byte block,
* the job's marker is at the intake,
* the data channel has no burst queued, or
* the only queued burst sends its last beat in this cycle.

A burst therefore waits for more records only while the data channel is
busy, and the data channel never idles for a close. A record that finds the
open burst full and not yet closed waits at the intake. A closing burst is
loaded into the address register and pushed into a four-entry burst queue in
the same cycle, so ``awvalid`` for a burst is never later than its first
``wvalid``. The data side sends the head record's words 0 to 3 and then
words 4 to 7, and raises ``wlast`` on the burst's last beat.

Retirement
----------

The queue of ``csw_write_retire`` holds 32 one-bit entries, in issue order,
a burst entry for every closed burst and a job-end entry for every marker. A
marker is taken only once no burst is open, so the job's bursts are always
queued ahead of its end. ``bready`` is high while the head is a burst entry,
and each write response pops one. A response other than OKAY marks the job
that is retiring next. A job-end entry at the head retires its job in that
cycle, pops the summary FIFO of ``csw_write_retire``, and drives
``retire_*`` from a register one cycle later. A job that wrote nothing
retires as soon as its end reaches the head, that is, once the job ahead of
it has retired. When the queue is full, no burst closes and no marker is
taken.

Reset
-----

Every valid bit, FIFO, counter, the open burst, the address valid, the beat
index, the write error flag and the retirement valid are reset.
``job_ready``, ``rec_ready``, ``awvalid``, ``wvalid``, ``bready`` and
``retire_valid`` are gated with ``rst_n``, so they are low in every cycle in
which ``rst_n`` is low. ``job_ready`` and ``rec_ready`` are high in the first
cycle after ``rst_n`` rises, and a job and a record offered then are taken at
the first edge that samples ``rst_n`` high.

Verification
------------

The unit testbench (``dv/units/ccl_out``) drives records and markers with
random gaps, and plays a write slave with random ``awready`` and ``wready``,
write responses after a random latency of up to 30 cycles with random
``bvalid``, and an error response on 5% of the bursts. It checks every burst
(fields, length, the 256-byte rule, the address of every record), every beat
against a model of the filter and the capacity written from the interface
specification, ``awvalid`` no later than the first ``wvalid``, and every
retirement (order, counts, flags, and all the job's write responses taken
first). The bound checker (``dv/ccl/checkers/csw_ccl_out_checker.sv``)
asserts stable AW and W payloads under backpressure, quiet outputs in reset,
the burst shape, beats only for a queued burst, no overflow of any queue, no
marker with an open burst, and consistent counts at retirement.

=======================  ==========================================================
Test                     Content
=======================  ==========================================================
``ccl-out-random``       capacity 0, capacity reached, every record filtered, a job
                         without records, then 150 random jobs of up to 23 records
                         with random minimum area and capacity
``ccl-out-rate``         8 jobs of 64 records offered every cycle, memory always
                         ready
``ccl-out-reset``        random jobs under random traffic, reset for 1 to 5 cycles
                         five times, a job pushed at the first edge after each
                         reset, then more jobs
``ccl-out-short``        300 jobs of 0 to 2 records, most with nothing written
=======================  ==========================================================

In ``make test-ccl-out-rate`` the 512 records took 1,030 cycles from the first
record offered to the last retirement, 0.497 records a cycle, which is the
data channel's two beats a record.

Move of the retirement queue
----------------------------

The pending queue, the summary FIFO, the write error flag and the retirement
registers moved into ``csw_write_retire`` in commit ``97d0382``, a change meant
to keep the unit's behaviour. ``make out-equiv`` synthesizes ``csw_ccl_out``
of commit ``817b729`` and proves the new RTL equal to that netlist after both
are held in reset for two cycles. The CCL tests were run again on the new
RTL with the checker of ``csw_write_retire`` bound: the five unit tests of
this unit, the 20 top-level tests and the two top-level runs from a random
initial state.

=============================================  ============================================
Run                                            Result on commit ``97d0382``
=============================================  ============================================
``make out-equiv``                             proved, 440 outputs compared, in 126 s and
                                               in 273 s on a second run with the machine
                                               busy
``make test-ccl-out-*`` (5 tests)              all pass
``make test-ccl-*``, 22 top-level runs         all pass
=============================================  ============================================

As a check of the comparison itself, the same run against a copy of the new
RTL in which a job's write error flag was never cleared reported a
difference in 19 s. The ``ccl-model-selftest`` test does not use the RTL and
was not run.

Timing
------

``make synth SYNTH_UNITS=csw_ccl_out SYNTH_BUILDS=ccl`` on commit ``db1fe49`` gave 12,850 cells and
a worst setup slack of 1,147 ps at 2,604 ps, before placement, on a path
from ``job_push`` into the context FIFO. The unit has not been laid out.
