Coswig-HIST verification
========================

The block is verified at the top level by one SystemVerilog testbench that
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
compiled with it when they exist.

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
test but ``measure`` and ``measure-spectral``.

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
``mixed``              20 mixed histogram and spectral jobs with one bad
                       descriptor, in order, one record each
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
``measure``            the throughput figures below and the 256-bin job's latency
``measure-spectral``   the latency of a full spectral job, apart so that a miss
                       is reported on its own
``model-spectral``     the model alone against every case file's fft2 values
=====================  ==========================================================

Measurements
------------

The ``measure`` and ``measure-spectral`` tests use a fixed 120-cycle read and write response latency,
no gaps and no backpressure, and registers at reset values except
``IRQ_ENABLE.DONE`` and the sweep period of one job. Frames are 256x256
random 12-bit pixels with bus-aligned rows. Throughput is pixels over the
cycles from the first to the last pixel beat accepted, both included. Latency
is counted from the last pixel beat accepted to the rise of ``irq``. Each
figure is printed as ``CSW_MEASURE name value target target``, with the build
as the first word of the name, and the test fails when one is missed.

==========================  ==============  ==============
Measurement                 Large target    Small target
==========================  ==============  ==============
``random-priv-bins``        15.5            3.8
``flat-frame``              15.5            3.8
``unaligned-8bit``          15.5            3.8
``random-shared-bins``      10              2.5
``random-priv-bins-sweep``  15.5            3.8
``*-latency``               400 cycles      400 cycles
==========================  ==============  ==============

The sweep job uses a period of 4,096 cycles (large) or 600 (small). The
``unaligned-8bit`` job reads 8-bit rows that start 5 bytes into a beat, so
each row takes one more beat than an aligned one. The latency is measured on
the 256-bin (64 in the small build) job and, in ``measure-spectral``, on a
spectral job with N = 64, 8 pairs and 8-bit pixels.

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
simulator's coverage report is the record; the testbench does not read its
own coverage.

Running
-------

``make test`` runs every test above on both builds with seed 1 (large) and 2
(small). The testbench also builds in Verilator 5.052 with ``--timing``,
``--assert`` and ``--coverage-user`` for the coverage target, and we have run
a subset of the tests there. Further seeds can be tried by calling
``dv/scripts/run_sim.sh`` with the same arguments and another seed.
