Coswig-HDR verification
=======================

The HDR block has one transaction-level reference model, one top-level
testbench that compares the design with it, a unit testbench for each unit,
and a bound checker for every unit. The model and the top-level testbench
were written from the HDR interface specification and the port list of
``csw_hdr`` by engineers who did not read the RTL. Where the design and the
specification disagree, the specification decides.

Reference model
---------------

``csw_hdr_model`` (``dv/hdr/model/csw_hdr_model_pkg.sv``) maps a job's
descriptor, parameter set and memory image to everything the specification
defines for it:

* the read bursts in issue order, with their addresses and lengths;
* the merge of every pixel (linearize, knee, ghost test and policy, the
  blends in turn, clipped), with the raw values masked to the format;
* the temporal denoise of every pixel (difference, the 3x3 sum with the edge
  repeated, the motion index, the blend) and the output word;
* the three counts over the words written, and the configuration error of a
  bad descriptor;
* the prefix of a job with read errors: which groups read a failed burst,
  which groups count as received, and which output groups are written.

The model reads the previous frame from the memory image as it is before
the job. The testbench keeps a model image in which each job's expected
writes are applied in job order, so a barrier job that reads an earlier
job's output and a job that updates its previous frame in place are
predicted right.

``make test-hdr-model-selftest`` checks the model on hand-worked cases
(blend factors 0 and 256 exact, a blend between its inputs, the dead zone at
-128 and 127, both ghost policies, both clip causes, the motion index clamp,
the edge repeat at height 1 and width 16, the read-error rule on a small
frame) and against the outputs of six scene files computed by the scene
script in NumPy integer arithmetic from the same specification. The two
implementations agree bit for bit on all six files (56,092 checks).

Test scenes
-----------

``scripts/gen_hdr_scenes.py`` writes the scene files of
``dv/tests/cases/hdr_*.txt`` (``make`` does not run it; the files are
committed and say how to regenerate them). Each file holds the raw
exposures, the parameter set, the ideal linear value of every pixel and the
script's own outputs.

* ``hdr_static``: a static noise-free scene spanning 2^20 with three 12-bit
  exposures, each quantized and clipped at its format.
* ``hdr_noise``: a static scene with Gaussian noise of 1 raw LSB in every
  exposure, over an initial frame and 8 more, with the longest exposure at
  a gain of 4.0.
* ``hdr_moving``: a noise-free scene whose object moves between exposures.
* ``hdr_random_a`` to ``_c``: random parameter sets and previous words with
  flag bits set, for the self-test.

Top-level testbench
-------------------

``tb_hdr`` (``dv/hdr/tb``) runs ``csw_hdr`` with its shipped parameters on
the shared AXI memory model of ``dv/common/csw_axi_memory_pkg.sv``. The
memory model has random or fixed latency and ready/valid backpressure on
every channel, injects read and write errors at a chosen beat of a chosen
burst, and checks the AXI rules of every burst (signals held while valid,
INCR, size and alignment, no 256-byte crossing, ``wlast``, strobes,
outstanding limits, quiet ports in reset). The register driver is the one of
``dv/common/csw_register_pkg.sv``.

The scoreboard checks:

* every read burst against the model's read list, in order, and inside the
  job's frames;
* every written word (address, data and strobes) in raster order, nothing
  outside the job's words and nothing written twice;
* every completion record (flags, tag and the three counts);
* that a barrier job reads only after every earlier job's writes were
  answered, and that a record that lands in an empty completion queue came
  after its job's last write response;
* at the end, that every expected word was written and nothing is left in
  flight.

Every test has a cycle watchdog and a fixed seed, and ``HDR_SEED`` replaces
the seeds. ``make regress-hdr`` runs 19 of the random, error and reset tests
over many seeds (``SEEDS``, ``SEED_START``, ``HDR_REGRESS_TESTS``). On commit
``153eb7b``, ``make regress-hdr SEEDS=8`` passed all 152 runs of seeds 1 to
8.

=============================  ===============================================================
Test                           Contents
=============================  ===============================================================
``hdr-registers``              reset values and access of every register, unmapped words
``hdr-smoke``                  one small job for each E, with and without denoise
``hdr-random``                 random jobs, random latency and backpressure on every channel
``hdr-mixed``                  20 mixed jobs (E 1 to 4, with and without denoise, a bad
                               descriptor, a barrier job) under random read and write
                               backpressure, in order, exact, one completion each
``hdr-queue-overflow``         a push into a full queue, dropped with the sticky error
``hdr-bad-descriptor``         each cause of a bad descriptor between good jobs
``hdr-locked-set``             a write to a locked set (SLVERR, ``ERROR.LOCKED``, set
                               unchanged), then the same write once its last job retired
``hdr-read-error``             failed read bursts at random beats (12 jobs)
``hdr-read-error-long``        the same over 60 jobs
``hdr-read-error-follow``      two failed jobs ahead of a clean one, 30 jobs
``hdr-read-error-edges``       the first and last beat of a row and of a frame, each prefix
                               checked word for word with nothing written after it
``hdr-read-error-backlog``     failed jobs while the write side is backed up
``hdr-write-error``            write response errors, only their job marked
``hdr-unmapped``               reads and writes of unmapped words
``hdr-reset``                  reset in mid-traffic, then an access on every port in the
                               first cycle after reset, then a good job
``hdr-alternate``              E = 1 without denoise and E = 4 with it, back to back
``hdr-widths``                 widths 16, 48, 1,040, 4,000 and 4,096 with denoise for E = 1
                               and 4, and one-row frames
``hdr-barrier``                a barrier job that reads the previous job's output in place
``hdr-scene-static``           the static scene within the quantization of the exposures
                               each pixel used plus one LSB of the ideal value
``hdr-scene-noise``            8 denoised frames of the noise scene, ratio of the noise
                               deviations at most 0.5
``hdr-scene-moving``           ghost flags where the object moved inside a blend range and
                               never in static areas
``hdr-measure-e2``             E = 2 without denoise at 120 and 253 cycles of read latency
``hdr-measure-e3t``            E = 3 with denoise at 120 and 253 cycles of read latency
``hdr-measure-e4t``            E = 4 with denoise at 253 cycles
``hdr-measure-latency``        completion after the last read beat, every E, with and
                               without denoise, 120 cycles of read and write latency
``hdr-mixed-random-init``      ``hdr-mixed`` with every state bit of ``csw_hdr`` random
``hdr-reset-random-init``      ``hdr-reset`` with every state bit of ``csw_hdr`` random
=============================  ===============================================================

A pixel of the static scene uses exposure j + 1 when ``alpha_j`` is above 0,
and when ``alpha_j`` is 256 the exposures 0 to j no longer count. The noise
ratio is the deviation from the ideal over every unclipped pixel after the
eighth denoised frame, over the same after the initial merged frame. The
noise test runs frames 1 to 4 ping-pong and frames 5 to 8 in place, each
with ``BARRIER`` set and random backpressure.

Cover points
------------

The environment samples covergroups on E x denoise x ghost policy and the
job's outcome, bursts per slice (1 to 6) crossed with partial last slices,
job boundaries inside the read stream with and without a change of stream
mix, read issue stalls inside a job (an inferred full ring), outstanding
reads, register events (locked-set write, barrier wait, queue overflow,
unmapped access, reset) and read-error positions (first and last beat of a
row and of a frame, random). A full ring is also a cover property of the
fetch checker. The HDR tests do not run in ``make coverage`` yet, so no
figure is given for them.

Unit testbenches and checkers
-----------------------------

Each unit has a testbench of its own under ``dv/units/hdr_*``, with its
expected values computed in the testbench from the specification, and a
bound checker under ``dv/hdr/checkers``. The tests are listed in each unit's
design notes (csw_hdr_regs, csw_hdr_fetch, csw_hdr_merge, csw_hdr_tnr and
csw_hdr_out). The fetch tests cover slot order and bank use for every stream
mix, pacing, every partial last slice, job boundaries between stream mixes,
bad jobs, read errors and a full ring. The denoise tests cover the window
borders, the drain, job changes, empty jobs and the read-error cut.

What is not run
---------------

* ``make coverage`` leaves out the HDR tests, and no HDR coverage gate is
  set. The testbenches build under Verilator, and a few tests were run there.
* No HDR proofs are in ``make formal``.
* No HDR layout, gate-level run or equivalence of a synthesized netlist.
