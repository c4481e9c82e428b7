Coswig-HIST verification
========================

The block is tested at the top level by one SystemVerilog testbench that
drives the register slave as firmware would, serves the two memory masters
from a sparse memory model, and compares every result with a
transaction-level reference model. The model and the tests are written from
the interface specification alone. Where the design and the specification
disagree, the specification decides.

Testbench
---------

The testbench top (``tb`` in ``dv/tb/csw_tb_top.sv``) instantiates
``csw_hist_large``, or ``csw_hist_small`` when ``CSW_SMALL`` is defined. It
owns the clock, the synchronous reset and a cycle watchdog (``+MAX_CYCLES``,
3,000,000 by default and 12,000,000 for the two longest tests). The test is chosen by ``+TEST=name``, and the spectral
case folder by ``+CASES=dir``. The bound checkers in ``dv/checkers`` are
compiled with it when they exist. Besides the checker of each unit,
``csw_fifo_checker`` and ``csw_skid_checker`` are bound to every instance of
the common FIFO and skid buffer, and the unit tests of the units that use
them compile them too. They check the count and flags against the pushes and
pops, that a refused push or a stalled output beat is held, and that entries
leave in order. A FIFO deeper than 16 entries is checked for order on one
sampled entry at a time.

We use plain classes, no UVM:

* ``csw_register_driver`` performs AXI4-Lite reads and writes. Address and
  data of a write are offered in random order with random delays, and
  ``prot`` is random.
* ``csw_axi_memory`` is the slave on both memory masters. Reads return after a
  random or fixed latency with random gaps in ``rvalid``. Writes see random
  ``awready`` and ``wready`` and a random or fixed B latency. It can answer
  SLVERR on a chosen read beat of a job and on the first write burst of a job.
* ``csw_scoreboard`` holds every pushed job in order with its expected read
  bursts, write bursts and record. It checks each record against the model and
  compares every output word in memory when the record is popped.
* ``csw_model`` (``dv/model/csw_model_pkg.sv``) is the reference model. It
  predicts the descriptor checks, the private path decision, the burst
  sequence, all output words (histogram bins with tiles and side bins, phase
  bins and the rounded combine outputs) and the completion record. After an
  injected read error it counts only the pixels of earlier beats of the job.
* ``csw_env`` holds the firmware routines and the tests.

The memory model checks every burst against the specification:

* ID 0, INCR, ``AxSIZE`` of the bus width, ``AxLOCK`` 0, ``AxCACHE`` 4'b0011,
  ``AxPROT`` 0, ``AxQOS`` 0, bus-aligned address, no 256-byte crossing.
* Read and write bursts exactly as predicted, in job order (after a read
  error the job's remaining read bursts may be missing).
* No more than 32 read bursts outstanding. After a read error, no read of
  the next job may raise ``arvalid`` later than the cycle the error beat is
  accepted while beats of the failed job are still due. A read whose
  ``arvalid`` was already high must complete under AXI rules, so it is
  allowed.
* ``wstrb`` set on every byte of the job's output words and clear past the
  last word, ``wlast`` on the last beat, ``awvalid`` no later than the first
  ``wvalid`` of its burst. Because every strobed byte must lie in a job's
  output region, nothing else in memory can be written.
* Every ``valid`` and ``ready`` output of both masters and of the register
  slave low while in reset.

Each record must arrive only after the write response of the job's last
burst. ``STATUS.IRQ`` must stay clear while ``IRQ_ENABLE`` is 0. At the end
of a test ``STATUS`` must show ``INIT_DONE`` alone,
``DONE_HEAD`` must read 0 and ``ERROR`` must hold exactly the error bits of the
records since reset. The test then clears ``ERROR`` by W1C and reads it back.

The spectral cases are written by ``dv/scripts/gen_spectral.py`` into
``dv/tests/cases`` and committed. For every even N from 4 to 64 the script
takes the basic DFT coefficient set of *The Mapped Real Transform* reference
thesis (section 3.2.6), checks its size against the thesis' tables, and
writes a random block with its double-precision ``numpy.fft.fft2`` values at
those pairs. Four more files hold blocks of 16-bit maximum pixels for N = 4,
6, 62 and 64. A missing or short case file fails the test. Run
``make spectral-cases`` to write them again.

Tests
-----

Every test runs on both builds as ``top-large-NAME`` and ``top-small-NAME``
with a fixed seed. Random read latency, gaps and backpressure are on in every
test but ``measure``, ``measure-spectral`` and ``measure-direct``.

=====================  ==========================================================
Test                   What it checks
=====================  ==========================================================
``registers``          ID, VERSION, CAPS0, CAPS1, unmapped SLVERR with data 0,
                       writes to read-only registers, byte strobes, reserved bits,
                       byte addresses, a read and a write at once, pop of an empty
                       completion queue
``hist-random``        40 random histogram jobs (formats, shifts, offsets, tiles,
                       strides, ROI sizes)
``hist-offsets``       ROIs at every byte offset within a beat for all four
                       pixel widths
``hist-tiles``         tile widths 1, 2, 3, 15, 16 and 17 with remainders, and
                       grids the ROI does not fill
``hist-full-bins``     ``T * B`` equal to the shared bin count: one tile, and a
                       4x4 grid
``hist-flat``          flat gray frames on the private and the direct path
``hist-private``       private-path jobs with ``PRIV_BINS`` bins, and one bin
``hist-wrap``          ROI rows that wrap past the top of the 40-bit address
                       space
``hist-wide-rows``     rows of 65,535 pixels, and 16-bit rows on both sides of a
                       row end 2^17 bytes past the first beat, at offsets 0, 1
                       (2 for 16-bit pixels) and the top of the bus, on both
                       paths, a 1 x 65,535 ROI and an image of 3.1 million
                       pixels (0.8 million in the small build)
``descriptor-reuse``   pushes after changing only the output base, with push
                       data that has no bit 0
``hist-sweep``         private jobs, random and flat, with sweep periods of 16,
                       37, 100 and 250 cycles
``hist-hazard``        same-bin updates 1 to 12 beats apart on both paths, and
                       beats whose lanes hit distinct bins of one bank
``hot-bin``            a flat frame of 4.5 million pixels (stride 0), so one
                       private entry passes its flush threshold, with sweeps on
``write-stall``        jobs and bin set swaps under a slow write channel
``spectral-random``    every even N from 4 to 64 with its whole basic pair set,
                       bit exact against the model and within the bound of the
                       fft2 value
``spectral-maximum``   16-bit maximum blocks, N = 4, 6, 62 and 64
``mixed``              20 jobs back to back (private, direct and tiled
                       histograms, spectral, 8- and 16-bit pixels, one bad
                       descriptor), in order, one record each, every record
                       popped on its interrupt
``bad-descriptors``    each descriptor check on its own, each followed by a good
                       job
``read-error``         SLVERR on the first, the last or a random beat of a
                       histogram or spectral job, partial counts, the next job's
                       reads
``write-error``        SLVERR on a write response, ``WRITE_ERROR`` on that job
                       alone
``queue-overflow``     20 pushes behind a long job, ``QUEUE_OVERFLOW``, the jobs
                       that were kept
``reset``              reset with reads in flight, a push in the first cycle after
                       reset, fresh jobs, then a reset with writes in flight and
                       fresh jobs again
``reset-reads``        reset with reads outstanding while ``rready`` is low
``reset-replay``       reset while direct jobs over every shared bin are read
                       behind a slow write channel
``reset-flush``        reset 0 to 24 cycles after the last pixel beat of a
                       ``PRIV_BINS`` private job
``reset-readout``      reset during readout with ``awready`` or ``wready`` held low
``reset-init``         a second reset 4 to 100 cycles after the first, while the
                       bins are cleared
``race-w1c``           W1C of ``ERROR.WRITE`` around the retirement that sets it
                       again
``race-pop``           ``DONE_POP`` around the retirement of the next record
``race-push``          a push around the first dispatch after reset, behind one
                       descriptor and behind a full queue
``mixed-random-init``  ``mixed`` with every state bit of the design starting random
``reset-random-init``  ``reset`` with every state bit of the design starting random
``measure``            the throughput figures below and the 256-bin job's latency
``measure-spectral``   the latency of the full spectral job with two pair sets,
                       apart so that a miss is reported on its own
``measure-direct``     the latency of direct jobs, with and without bank
                       conflicts, against their bound
``model-spectral``     the model alone against every case file's fft2 values
=====================  ==========================================================

The ``one-job`` test, a single random histogram job run to its completion
record, is not in this list. It runs only in ``make gls``, after the netlist
leaves reset from unknown state.

Reset in each phase
-------------------

Each ``reset-*`` test resets the block three or four times in its phase.
From the second cycle of reset the testbench offers a write of 3 to
``IRQ_ENABLE`` and a read, and the monitors require every ``ready`` and
``valid`` output to stay low. In the first cycle after reset a register write
and a read are offered together, and the descriptor of a good job is then
written and pushed. ``INIT_DONE`` must be set within 300 cycles, no pixel read
may be issued before it, and ``IRQ_ENABLE``, ``ERROR`` and ``SWEEP_PERIOD``
must read 0. The pushed job and six fresh ones (a direct job over every shared
bin, a private job, a spectral job and three random histograms) must then give
exact results, so bins left dirty by the reset are caught.

Races
-----

The cycle in which a job retires or is dispatched is not visible at the ports,
so each race test places the access at many distances from an event that is.

* ``race-w1c`` and ``race-pop`` run small jobs with a fixed 20-cycle write
  response latency and place the W1C or the pop 12 to 30 cycles after the job's
  last write beat. With ``IRQ_ENABLE`` set to the bit under test, the irq
  waveform shows where the access landed. A low pulse of k cycles means the
  retirement came k cycles after the access, which gives the distance from the
  write response at which the two meet. All pulses must agree on it. At that
  distance the W1C must leave the bit set, and the pop must leave exactly the
  new record at ``DONE_HEAD``. The test fails if no try met that distance.
* ``race-push`` stages the race job after reset behind one empty descriptor,
  or behind 16 so that the queue is full, and pushes it at one of 44
  consecutive cycles before the first irq. Dispatch waits for ``INIT_DONE``,
  so the push lands to the cycle. Behind a full queue the pushes must be
  dropped up to one cycle and kept from the next, and that cycle is taken as
  the dispatch. Behind one descriptor every push must be kept. The test fails
  if the boundary is not found or no push behind one descriptor met it.

Measurements
------------

The ``measure``, ``measure-spectral`` and ``measure-direct`` tests use a fixed
120-cycle read and write response latency, no gaps and no backpressure, and
registers at reset values except ``IRQ_ENABLE.DONE`` and the sweep period of
the sweep jobs. Frames are 256x256
random 12-bit pixels with bus-aligned rows. The private jobs use ``SHIFT`` 4
(large) or 6 (small) and the shared job ``SHIFT`` 0 (large) or 2 (small), so
the pixels cover exactly the value bins. Throughput is pixels over the
cycles from the first to the last pixel beat accepted, both included. Latency
is counted from the last pixel beat accepted to the rise of ``irq``. Each
figure is printed as ``CSW_MEASURE name value target target``, with the build
as the first word of the name, and the test fails when one is missed. A
figure held to a known issue's figure is printed with ``listed`` in place of
``target``.

==========================  ==============  ==============
Measurement                 Large target    Small target
==========================  ==============  ==============
``random-priv-bins``        15.5            3.8
``flat-frame``              15.5            3.8
``unaligned-8bit``          15.5            3.8
``random-shared-bins``      10              2.5
``random-priv-bins-sweep``  15.5            3.8
``*-latency``               400 cycles      400 cycles
``*-latency`` (direct)      bound           bound
==========================  ==============  ==============

Before the 256-bin (64 in the small build) job runs, the test checks from its
pixels that every lane reaches every private word, so the end flush starts
with every word dirty. The lane of a pixel is its ROI column mod ``LANES``,
and word ``w`` holds bins ``2w`` and ``2w + 1``. No lane gets enough pixels
to reach its flush threshold. The test does not read the design's dirty
vector.

The ``random-priv-bins-sweep`` job runs at the periods of the interface
specification, 4,096 cycles (large) and 700 (small). A pass stalls intake
for up to ``PRIV_BINS / 2`` cycles, so a period ``T`` leaves at least
``LANES * (1 - PRIV_BINS / (2T))`` pixels a cycle over whole periods, which
meets 15.5 from 4,096 and 3.8 from 640 cycles. In the small build the
256x256 frame spans about 27 periods and can take one pass more than its
whole periods, which leaves it just under 3.8 at 640 cycles, so the
specification gives 700. The small build also measures the job with a 600-cycle sweep
(``random-priv-bins-sweep-600``) and holds it to 3.78, the figure of its
known issue.

The ``unaligned-8bit`` job reads 8-bit rows that start 5 bytes into a beat, so
each row takes one more beat than an aligned one. The latency is measured on
the 256-bin (64 in the small build) job and, in ``measure-spectral``, on a
spectral job with N = 64, 8 pairs and 8-bit pixels.

``measure-direct`` checks the bound that the interface specification gives
for jobs off the private path, ``40 + B + L + LANES * H`` cycles with
``H = 18 + G * P``. Its jobs are:

* a histogram over every shared bin (4,096 bins in the large build and 1,024
  in the small one, with 1,025 and 1,026 beats);
* an 8-bit histogram whose groups all put their lanes on distinct bins of
  bank 0, so that every group is replayed for ``LANES`` cycles (255x4
  pixels into 257 bins in the large build and 255x8 pixels into 128 bins in
  the small one, on rows 1 byte off alignment);
* in the large build, the bank walk of 16-bit pixels, where group ``g`` of
  the frame puts its 16 lanes on distinct bins of bank ``5g mod 16``;
* in the small build, the spectral job with N = 64, 8-bit pixels and all
  eight pairs (0,8), which puts the four lanes of every group on distinct
  bins of one bank for every pair, and a spectral job with N = 34, 8 pairs
  and 8-bit rows that start 6 bytes into a beat.

The large build sends every spectral job to the private bins. In the small
build the N = 64 job of ``measure-spectral``, with pairs (j + 1, 3j) and
with all eight pairs (0,8), does not use the private bins either, so the
specification bounds it by 632 cycles. The test holds it to the
requirement's 400 cycles, which it misses, and to 632 as its listed figure.
It stays on the known-issues list, which excuses only a latency between the
two.

The latencies below were measured by ``make test-top-<build>-measure-spectral``
and ``make test-top-<build>-measure-direct`` on commit ``f0d0bcc`` (``9369cf0`` for
the one-bank histogram), and by ``make test-top-<build>-measure`` on commit
``bc48dff`` for the first row, with the pixels over every value bin.

=====================================  =====  =====  =====  ===========
Job                                    Large  Bound  Small  Bound
=====================================  =====  =====  =====  ===========
histogram, ``PRIV_BINS`` bins          347    400    251    400
spectral, N = 64, pairs (j + 1, 3j)    380    400    453    400 (632)
spectral, N = 64, pairs (0,8)          284    400    580    400 (632)
histogram over every shared bin        1,190  1,521  1,178  1,270
8-bit histogram, one bank              557    577    357    378
bank walk, 16-bit                      578    753
spectral, N = 34, 8 pairs                                   341    512
=====================================  =====  =====  =====  ===========

The two spectral jobs of the large build and the first row use the private
bins. In brackets is the specification's bound for a job whose test checks
the requirement's figure.

The bound follows from the depths of the units. At the last pixel beat the
fetch unit holds its output group and at most three more groups of 8-bit
pixels (two of wider ones). The index unit (three stages and its output
skid buffer) holds 5 beats, the private unit's 8 credits cover its stages
and output FIFO, and the conflict unit holds 5 (its input skid buffer, stage
B and both stage C slots). Stage C releases a beat once every lane is in its
bank queue, and each queue takes at least one entry a cycle, so a beat takes
at most ``LANES`` cycles there. The 40 cycles cover the path from the fetch
output to stage C, the marker behind at most 8 queue entries, ``set_drained``
in the sixth cycle after the last marker is accepted, at most 10 cycles of
the output unit beyond ``B + L`` (csw_out unit notes, Completion latency) and
the interrupt one cycle after retirement.

Runs of the testbench with a signal monitor bound in (not part of the suite)
counted the beats that passed stage C after the last pixel beat. An 8-bit
one-bank histogram into 512 bins, with widths of 16 to 288 pixels and rows 0
to 31 bytes off alignment, held up to 22 beats, and the 16-bit one up to 21, as ``H``
gives. The longest of these took 606 cycles, 357 beyond ``B + L``, with 21
full groups held. After the marker left stage C the rest took at most 25
cycles beyond ``B + L``. In the small build, the N = 64 spectral job with
pairs (K1, 8), each ``K1`` either 0 or one random value, took 495 to 580
cycles over six seeds, and with all pairs (0,8) it held 42 beats. A separate
probe of 2,980 jobs of both builds (one-bank and bank-walk patterns,
random pixels, many shapes, offsets, tile grids and pair sets), chosen
without reference to the RTL, stayed within the bound by at least 20 cycles
in the large build and 21 in the small one. Its longest drains, 372 and 107
cycles beyond ``B + L``, are the one-bank histograms of ``measure-direct``.

Cover points
------------

The covergroups in ``csw_coverage`` count what the ports show:

* per job: mode, pixel format, private or direct path (from the record),
  configuration, read and write errors, the first byte's offset within a
  beat, and the tile count, with mode crossed with path and with format;
* per burst: read or write, burst length (1, 2 to 7, 8, 9 to 32), and a last
  write beat with clear strobes;
* the descriptor queue empty, partly filled and full, and a dropped push.

Merges, bank conflicts and flush races are internal to the design and cannot
be observed at the ports. The flat frame and the one-bin private job force
merges and a single hot bin, but their occurrence is not counted here. The
simulator's coverage report is the record, and the testbench does not read
its own coverage.

Running
-------

``make test`` runs every test above on both builds with seed 1 (large) and 2
(small). The two ``random-init`` tests pass the simulator's random initial
state option from ``tools/tools.mk`` with the same seed. ``make coverage``
builds the same testbenches in Verilator 5.052 and runs every test there too
(see the coverage notes). ``make regress`` runs the random tests on further
seeds, as described below.

Seed sweep
----------

``make regress`` runs the random top-level tests on both builds over many
seeds, outside CI. Each run is compiled and judged as in ``make test``, with
the seed passed to the simulator, and a test named with ``-random-init`` also
takes that seed for the random initial state of the design. The runs go
``JOBS`` at once with seeds outermost, so a sweep cut short has run every test
on its first seeds. Logs, results and run times are kept in
``$(BUILD)/regress``.

A run fails when the simulator exits with an error, when the testbench's
cycle watchdog expires, when no ``CSW_TEST_RESULT PASS`` line is printed, or
when it passes the wall-clock limit. The target then prints a table of runs,
passes, failures and known issues for each test and build, and one line for
every failed run with its test, build, seed and first error line. It fails
when a run left no result, or failed in a way that ``dv/known_issues.txt``
does not excuse. As in ``make test``, that list excuses a test only when the
run ended as a testbench failure (the simulator's exit status, recorded in
the result file, and the testbench's failing result line), every error the
testbench printed holds the text given there and their count matches its own,
and the simulator reported no failed assertion or other error.
``make regress-summary`` prints the same from the results already there.

===================  ==================================  ======================
Variable             Use                                 Default
===================  ==================================  ======================
``REGRESS_TESTS``    test names                          the 20 tests below
``REGRESS_BUILDS``   builds                              ``large small``
``SEEDS``            seeds for each test and build       20
``SEED_START``       first seed                          1
``REGRESS_TIMEOUT``  wall-clock limit of a run, seconds  3600
``JOBS``             runs at once                        the number of cores
===================  ==================================  ======================

The default tests are ``hist-random``, ``hist-hazard``, ``hot-bin``,
``write-stall``, ``spectral-random``, ``mixed``, ``read-error``,
``write-error``, ``queue-overflow``, the six ``reset`` tests, the three
``race`` tests, ``mixed-random-init`` and ``reset-random-init``. For example,

.. code-block:: sh

   make regress BUILD=build/sweep JOBS=4 SEEDS=100 SEED_START=21 \
     REGRESS_TESTS="mixed read-error race-pop"

Results of ``make regress`` on commit ``59311d6``, run from a clean copy of
that commit in two calls. The first
ran the default list with seeds 1 to 20. The second ran ``mixed``,
``mixed-random-init``, ``read-error``, ``write-error`` and the three ``race``
tests from ``SEED_START=21``, and was stopped after seed 116 to free the
machine, so its summary was taken with ``make regress-summary`` over seeds 21
to 116.

============================  ======  ==========  ==========
Tests                         Seeds   Large       Small
============================  ======  ==========  ==========
the seven of the second call  1-116   116 of 116  116 of 116
the 13 other default tests    1-20    20 of 20    20 of 20
============================  ======  ==========  ==========

All 2,144 runs passed, and none was stopped by the watchdog or the wall clock.
They took 273 minutes of simulation on a loaded machine, from 1 to 71
seconds a run, the longest being ``spectral-random``. The seed changes the
stimulus of every test. In the first call each test gave 13 to 20 different
cycle counts over its 20 seeds on each build.

A third call, on commit ``3a40dea``, ran the eleven other top-level tests
under random backpressure (``registers``, ``hist-offsets``, ``hist-tiles``,
``hist-full-bins``, ``hist-flat``, ``hist-private``, ``hist-wrap``,
``descriptor-reuse``, ``hist-sweep``, ``spectral-maximum`` and
``bad-descriptors``) with seeds 1 to 10. All 220 runs passed, in 14 minutes of
simulation. The measurement tests, ``model-spectral`` and the unit tests were
not swept.

Internal cover points
---------------------

Merges, bank conflicts and flush races are counted by two cover modules bound
into the units, ``csw_cover_conflict_checker`` into csw_conflict and
``csw_cover_private_checker`` into csw_private. They read the units' internal
signals and hold covergroups sampled on the clock, with ``cover property``
statements for the single events. The simulator prints no covergroup report,
so each module also keeps its own counts and prints them at the end of
simulation as ``CSW_COVER`` lines. Under Verilator the covergroups and cover
properties land in the coverage database. The top-level tests pick both
modules up with the other checkers, and the unit tests of csw_conflict and
csw_private compile their own cover module.

Conflict unit points:

=========================  ===============================================================
Point                      Definition
=========================  ===============================================================
largest group              lanes of the beat's largest group (1, 2, 3 to 4, 5 to 8, 9 to 16)
distinct bins              groups in the beat, side classes included, same bins
side lanes merged          side classes whose group holds two lanes or more (0, 1, 2)
replay cycles              cycles a beat waits in the last stage (0, 1, 2 to 3, 4 or more)
queue full                 some bank queue holds 8 entries
lane held, ports           a lane is left over while its queue still had space
lane held, full queue      a lane is left over while its queue had no space
bank_ready low             a bank queue has an entry and ``bank_ready`` is low
marker waiting             a marker sits in the last stage without room in every queue
=========================  ===============================================================

A beat is sampled when it leaves the compare stage. Marker beats and beats
with no valid lane are not sampled.

Private unit points. The spacing of an op is counted in cycles from the
nearest older op of its lane on the same word, or from a word flush of that
word, up to the pipeline depth of 5:

=========================  ===============================================================
Point                      Definition
=========================  ===============================================================
same bin                   the nearer op was on the same bin, spacing 1 to 5
sibling bin                the nearer op was on the other bin of the word, spacing 1 to 5
after flush                the nearer op was a word flush, spacing 1 to 5
threshold vs sweep         a sweep flush of the word issues 1 to 5 cycles after an op that
                           crosses the threshold
threshold vs end flush     the same with an end flush
sweep pass dropped         the end flush starts while a sweep pass has words left
sweep takes a pixel slot   a sweep flush issues while a pixel beat waits
=========================  ===============================================================

At offset 5 the word flush issues, and reads its word, in the cycle the
threshold flush leaves the lane. These are the two events named in the
requirements, and each has a cover property. A flush ahead of the crossing
op cannot race with it, because the op then adds a single weight to 0. An end
flush cannot come at offset 1, because the marker takes a cycle.

Results
~~~~~~~

The table below comes from the ``CSW_COVER`` lines of ``make test`` on
commit ``746bef6``, in the run of ``.ci/run``. It covers the private and
conflict unit tests of both builds (36 runs) and the 35 top-level tests of
both builds (70 runs), all with the cover modules. Every run passed except ``top-small-measure-spectral``, which
misses its latency target (a known issue) and still printed its counts. A
test is listed when it hit every bin of the point in one build.

===========================  =================================================
Point                        Hit by
===========================  =================================================
largest group, every bin     conflict merge, replay, reset, throughput;
                             29 top-level tests (hist-random, hist-tiles, ...)
distinct bins, every bin     conflict merge, replay, reset; 25 top-level tests
                             (hist-random, hist-offsets, ...)
side lanes merged, 1 and 2   conflict merge, replay, reset; 17 top-level tests
                             (hist-random, read-error, write-stall, ...)
replay cycles, every bin     conflict replay, reset, stress, throughput,
                             hist-hazard, measure, measure-direct, reset-reads,
                             reset-replay
queue full                   conflict merge, replay, reset, stress,
                             throughput; 17 top-level tests (hist-flat,
                             hist-full-bins, hist-hazard, measure, ...)
lane held, ports             the same tests as queue full
lane held, full queue        conflict merge, replay, reset, stress
bank_ready low               conflict merge, replay, reset, stress
marker waiting               conflict replay, reset, stress
same bin, spacing 1 to 5     private spacing, random, hot-sweep, throughput,
                             back-to-back, pipeline-full; 19 top-level tests
                             (hist-private, hist-hazard, hist-flat, ...)
sibling bin, spacing 1 to 5  private spacing, back-to-back, pipeline-full,
                             model-flush-then-sibling and 3 more; 21
                             top-level tests (hist-private, spectral-random,
                             ...)
after flush, spacing 1 to 5  private flush-race, hot-sweep, random and 4 more,
                             hist-sweep
threshold vs end flush       offsets 2 to 5, private end-race (offset 2 also
                             in flush-race)
threshold vs sweep           offsets 1 to 5, private sweep-race
sweep pass dropped           private back-to-back, model-flush-then-sibling,
                             random and 3 more
sweep takes a pixel slot     private flush-race, hot-sweep, back-to-back and
                             5 more, hist-sweep, hot-bin, measure
===========================  =================================================

The small build has 4 lanes, so its groups and distinct bins stop at 3 to 4.
Six points are never hit in the top-level tests: a lane held by a full
queue, ``bank_ready`` low with an entry waiting, a marker waiting for room,
a dropped sweep pass and both threshold races. The first three are hit in
the conflict unit tests, whose bank side drops ``bank_ready`` at random, and
the last three in the private unit tests.

The two race points need their own stimulus. ``sweep-race`` charges a bin
to just under 2^22 right after a sweep pass (period 161 cycles) and moves the
crossing beat over the period one cycle at a time, so a sweep flush of the
word follows the crossing at every offset from 1 to 5. ``end-race`` puts 0 to
4 idle cycles or lower dirty words between the crossing beat and the marker,
for end-flush offsets 2 to 5. An offset of 1 before the end flush cannot
occur, because the marker takes a cycle. Both tests fail when an offset is
never met.

Both cover modules build under Verilator 5.052 with ``--timing``,
``--assert`` and ``--coverage-user``, and ``make coverage`` runs every test
with them compiled in, so their covergroups and cover properties reach the
coverage database as well.
