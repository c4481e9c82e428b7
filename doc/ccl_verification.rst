Coswig-CCL verification
=======================

The CCL block has one transaction-level reference model, two testbenches
that compare the design with it, a unit testbench for each of the other
units, and a bound checker for every unit. The model and the two main
testbenches were written from the CCL interface specification and the unit
port lists of the microarchitecture notes, by engineers who did not read the
RTL. Where the design and the specification disagree, the specification
decides.

Reference model
---------------

``csw_ccl_model`` (``dv/ccl/model/csw_ccl_model_pkg.sv``) maps a job's pixel
values to its records, counts and flags. It finds the blobs with a
whole-mask union-find over runs, row by row, with path halving. It never
uses the walk's stack or its union rule. From the components it derives
everything the specification defines:

* the records and their emission order (last row, then the column of the
  rightmost pixel in that row);
* the filter, the capacity and the found, written and filtered counts;
* the label overflow, by replaying each row's step order from the runs alone
  and counting live labels as ``C(y-1) + U(y-1) + A - E``;
* the records of a job cut by a read error, from the pixels received;
* per row, the run count R, the unions U and the classes C, which the
  row-bound check uses.

The mask library (``csw_ccl_masks_pkg``) draws typical masks (filled
ellipses of random centre, angle and semi-axes 4 to 64), checkerboards,
stripes, combs, nested rings, spirals, U shapes, random masks and the mask
of review case C1, with integer arithmetic only, so that every simulator
draws the same mask for a seed.

``make test-ccl-model-selftest`` checks the model on hand-worked cases
(single pixels, diagonal pairs in both connectivities, a U, nested rings,
the C1 and C2 masks, filter against capacity, read errors mid-row, a full
4,096 x 4,096 frame of value 65,535), against a breadth-first flood fill on
3,000 random masks, and against a second count of the live labels written
separately from the specification on 600 random masks with small pools.

Union-find testbench
--------------------

``dv/units/ccl_uf`` drives the walk, label and statistics units together
from masks. The testbench turns each mask into the run stream the way the
specification and the notes define it (runs with exact sums, a row end for
every row, the marker, and after a read error only the received runs), with
random gaps, and takes records with random or long stalls. Every record field,
the record order and both marker flags are compared with the model. Every
state bit of the three units starts random, and a progress watchdog fails a
job that stops.

=============================  ===============================================================
Test                           Content
=============================  ===============================================================
``ccl-uf-smoke``               a few small masks, rings of depth 3
``ccl-uf-all4x4-c4``, ``-c8``  every 4 x 4 mask (65,536 jobs) in one connectivity each
``ccl-uf-random``              2,000 random masks of 1 to 64 rows and columns at densities of
                               10% to 90%, both connectivities, some cut by read errors
``ccl-uf-random-full``         400 random masks at the shipped sizes, some 4,096 wide
``ccl-uf-random-pool16``       1,500 random masks on a pool of 16 labels, so that overflows and
                               read errors meet
``ccl-uf-directed``            a U and an arch, nested rings, combs whose teeth join in one row,
                               a spiral, stripes, blobs ending on the last row, single pixels,
                               rows and columns, 4,096-wide rows, 4,096-tall columns, the
                               typical mask and a full 4,096 x 4,096 frame of value 0xFFFF
``ccl-uf-c1``                  the C1 mask in both connectivities, alone and inside random jobs
``ccl-uf-c2-pool8``            C2: 4-connected checkerboard 2 x 16 on 8 labels (passes) and
                               2 x 18 (overflows in row 0), with and without record stalls
``ccl-uf-c2-full``             the same at 1,024 labels: 2 x 2,048 and 2 x 2,050
``ccl-uf-read-error``          jobs cut by a read error, each followed by a clean job
``ccl-uf-cut-every``           five small masks cut after every prefix of their pixels
``ccl-uf-overflow-pool*``      pools of 4, 5, 8, 12 and 16 labels, overflow at the first and
                               last steps of rows, losers of the row before still counted
``ccl-uf-reset``,              resets of 2 to 4 cycles (1 to 4 cycles) in mid-traffic and
``ccl-uf-reset-pulse``         during the pool fill
``ccl-uf-stall``               random record stalls of up to 60 cycles
``ccl-uf-long-stall``          record stalls of 100 to 3,000 cycles while checkerboards, combs
                               and dense masks are walked, some ending on a read error
``ccl-uf-deep``                nested arches of depth 4 to 1,024, so the open-class stack spills
                               to its RAM, and nested shapes whose depth changes within a row
``ccl-uf-back-to-back``        806 jobs with alternating connectivity and no gap, markers alone,
                               empty masks and full rows
``ccl-uf-row-bound-c4``,       C3: every row of the 512 x 512 checkerboards, a comb with 127
``-c8``, ``-comb``,            unions in one row, and 300 random masks checked against
``-random``                    ``R(y) + R(y-1) + max(U(y-1), U(y-2)) + 16`` cycles
``ccl-uf-label-wait-pool8``,   C2: a fresh step waits for a freed label still on its way
``-pool16``, ``-full``         through the label FIFO, at the pool's end, and the same row one
                               take longer overflows at that take
``ccl-uf-stack-refill``        nested arches 5 to 12 deep and a nest that drops a stack read
                               after a push into the full cache
``ccl-uf-hold-full``           rows whose row-end work fills the lookahead hold FIFO, with the
                               row bound checked
=============================  ===============================================================

The last three fail when the walk checker did not count the cover point
they are written for.

Top-level testbench
-------------------

``dv/ccl/tb`` tests ``csw_ccl`` through its ports, on the pattern of the
Coswig-HIST testbench, with plain classes:

* ``csw_register_driver``, shared with the Coswig-HIST testbench in
  ``dv/common``, performs AXI4-Lite accesses with address and data in random
  order.
* ``csw_ccl_axi_memory`` serves both masters with random or fixed latency and
  random backpressure on every channel (or ``awready`` and ``wready`` high one
  cycle in N, for a burst shape that does not depend on the seed), injects
  SLVERR on a chosen read beat or write burst, and checks every burst: ID 0,
  INCR, size 5, the fixed attribute fields, no 256-byte crossing, whole
  records, all strobes, ``awvalid`` no later than the first ``wvalid``, at
  most 32 reads outstanding, reads exactly as the specification lays them
  out, writes only inside the job's written records, and no access for a bad
  descriptor. It logs the records of each write burst for the tests to check.
* ``csw_ccl_scoreboard`` predicts each job with the model and checks its
  records in memory, its completion record and counts, the ``ERROR`` and
  ``STATUS`` registers after every retirement, the job order and the
  interrupt.

=============================  ===============================================================
Test                           Content
=============================  ===============================================================
``ccl-registers``              reset values, access types and reserved bits of every register,
                               ID, VERSION and CAPS
``ccl-smoke``                  one pixel, the C1 mask and random blobs
``ccl-random``                 40 jobs of random ROI, format, window, connectivity, stride and
                               offsets
``ccl-masks``                  typical masks, checkerboards, stripes, combs, rings (also 64
                               deep), spirals, a U, the C1 mask and random pixels
``ccl-sizes``                  width 4,096 with a few rows, height 4,096 with a narrow ROI,
                               width and height 1, a full ROI that is one blob, rows past the
                               top of the address space
``ccl-filter``                 area filters and capacities, capacity 0 and a capacity reached
                               in the middle of a job's records
``ccl-corners``                label overflow in row 1, rows of 256 unions and completions,
                               capacity 0 with no blob or every blob filtered, a capacity met
                               exactly, unmapped accesses beside each error bit
``ccl-capacity-burst``         16 bars and 16 filtered single pixels that all end on the last
                               row, with ``awready`` high one cycle in 64, so that records 8 to
                               11 leave as one four-record burst; capacities 10, 11 and 12 end
                               on its second, third and fourth record. The logged bursts must
                               show that burst whole in the uncut job and cut in the others,
                               each record is compared with the bar it belongs to, and the
                               bytes past the capacity are watched on the bus and in memory.
                               Run with fixed and with random latencies.
``ccl-full-frame``             one blob filling a 4,096 x 4,096 ROI of 16-bit pixels of
                               0xFFFF, window 0xFFFF to 0xFFFF, so that area and sum of values
                               reach their fields' top bits and the other sums their largest
                               values; each field of the record in memory is compared at its
                               bit positions with closed-form sums computed in the test, every
                               other bit must be 0, and the model must give the same record
``ccl-mixed``                  20 back-to-back jobs mixing connectivities and formats under
                               random read and write backpressure, in order, with the interrupt
``ccl-bad-descriptor``         every descriptor check, between good jobs
``ccl-queue-overflow``         pushes into a full queue, each outcome exact
``ccl-read-error``             read errors mid-row, each followed by a clean job
``ccl-write-error``            write errors, each followed by a clean job
``ccl-label-overflow``         a 4,096-wide 4-connected checkerboard, then clean jobs
``ccl-errors``                 every error case in a row, each followed by a clean job, and the
                               ``ERROR`` interrupt
``ccl-unmapped``               reads and writes of unmapped addresses
``ccl-reset``                  reset alone in mid-job, an access in the first cycle after it,
                               nothing of the lost jobs written or read afterwards
``ccl-mixed-random-init``,     the mixed and reset tests with every state bit of the design
``ccl-reset-random-init``      starting random
``ccl-measure-typical``        throughput and completion latency on three typical masks
``ccl-measure-checkerboard``   throughput on the 512 x 512 checkerboard in both connectivities
=============================  ===============================================================

Unit tests and checkers
-----------------------

The label, statistics, run, output and register units have unit testbenches
of their own (``ccl-labels-*``, ``ccl-stats-*``, ``ccl-runs-*``,
``ccl-out-*``, ``ccl-regs-*``), each against a small model in the
testbench. Their content is in each unit's design notes. Among them,
``ccl-labels-discard-8`` and ``-16`` rebuild the label pool with labels left
in its prefetch queue and fail unless four of them were dropped.

Each unit has a bound checker in ``dv/ccl/checkers``, and
``csw_fifo_checker`` and ``csw_skid_checker`` bind to every FIFO and skid
buffer. Among their assertions:

* the walk: a previous-row run whose start-of-row root is neither the stack
  top's nor new never occurs, the stack is empty at every row end and holds
  its top entry in flops whenever it is not empty, no request reaches the
  label unit while its tables are busy, ready and valid outputs are low in
  reset;
* the label unit: no label is allocated while live, the live count and
  ``alloc_exhausted`` match a per-label shadow, the pool holds every label
  after a fill or rebuild;
* the top: markers pass every unit in dispatch order, one job is in the walk
  at a time, flags and counts agree along the chain, and the pool holds
  every label at every job end.

Cover points
------------

The top-level testbench has covergroups on formats and connectivity, error
kinds, filter and capacity outcomes, unions and completions per row (from the
model) and overflow. The union-find testbench counts unions and completions
per row, stack depth, label reuse within a row, a winner that loses later in
the same row, and two chains of one class in one row, and prints the counts
as ``CSW_COVER`` lines, because the simulator prints no covergroup report.
The walk and label checkers hold cover properties for stack depths beyond the
flop cache and of 16 or more, a pop right after a push, a stack entry read
back from the RAM (also in the cycle of a pop of the last cached one), a
stack read dropped (also because a push moved its place), the lookahead hold
FIFO full, the touched flag moving down, chains with two or more losers,
replay forwarding, a label freed and taken again in one row, a fresh step
waiting for a label on its way through the FIFO, a label free but not at the
head, overflow, rebuild and the pool's discard of queued labels after a
rebuild. The checkers count each one and print the counts as ``CSW_COVER``
lines, and the unit notes of the walk and the label unit list the tests that
reached each in the run of every CCL test on commit ``27b4b47``. Every one
was reached. ``make coverage`` reads every one of them back from the
coverage database (see Coverage below).

Targets
-------

The throughput and latency targets of the specification are measured in
``make test`` by ``ccl-measure-typical`` and ``ccl-measure-checkerboard``,
and the per-row walk bound by the four ``ccl-uf-row-bound`` tests. Each fails
when its target is missed. The figures are in the README.

Mutants
-------

The block's 30 mutant rows (M36 to M65) run in ``make mutants``, see the
mutant notes.

Coverage
--------

``make coverage`` runs every ``ccl-`` test again under Verilator, unit and
top level, as it does the HIST tests (see the coverage notes). The CCL block
is gated on its own tests: at least 90% of the lines and 90% of the branches
of the files its tests compile (``rtl/common`` and the fetch unit included),
and every cover point of the CCL testbenches and checkers hit or waived.

In the run of ``.ci/run`` on commit ``33f2658`` every CCL test passed under
Verilator, and the CCL RTL reached 1,431 of its 1,435 lines (99.7%) and 592
of its 593 branches (99.8%). The misses are the default arm of the walk's
state case, which no reset or transition reaches, the walk's register that
holds a row-end request while the label unit is busy, which the label unit
never is at a row end, and the default arm of the fetch unit's read address
state case.

Of the 253 cover points counted on commit ``33f2658``, 243 were hit. Ten are covergroup
crosses that cannot occur, six of write bursts that would cross 256 bytes
and four of a met or exceeded capacity with no kept record. They are waived,
each with its reason, in ``dv/coverage/cover_waivers.txt``. Two walk cover
points were never hit before the walk's notes settled them:
``stack_top_in_flight`` (a stack top still being fetched) is a state that a
proof shows cannot occur, so the walk no longer waits for it and its checker
asserts ``stack_top_cached`` in its place, and ``alloc_waits_for_label`` (a
fresh step waiting for a label on its way through the free FIFO) is required
by the overflow rule and is reached by ``ccl-uf-label-wait-*``.

Seed sweep outside CI
---------------------

On the tests and RTL of commit ``b7b5a94`` we ran the random and stress
tests once more by hand on seeds 1001 to 1016, each test's own command with
only its seed changed (the seed of its random start state too, where it has
one): ``ccl-uf-random``, ``-random-full``, ``-random-pool16``, ``-stall``,
``-long-stall``, ``-read-error``, ``-reset``, ``-deep`` and
``-back-to-back``, and at the top level ``ccl-random``, ``-mixed``,
``-read-error``, ``-write-error``, ``-label-overflow``, ``-reset``,
``-errors``, ``-corners``, ``-mixed-random-init``, ``-reset-random-init``,
``-filter``, ``-masks``, ``-sizes`` and ``-queue-overflow``. All 368 runs
passed.

``make regress-ccl`` now runs the same sweep: every test of
``CCL_REGRESS_TESTS`` on ``SEEDS`` seeds from ``SEED_START``, with each
test's seed replaced by ``CCL_SEED``, and a log folder per seed. ``make
regress-ccl SEEDS=16 SEED_START=1001`` on commit ``9af2f47`` passed all 368
runs.

The list has since grown to every top-level and union-find test that draws
random stimulus, 36 in all: the tests above, ``ccl-uf-c1``,
``-reset-pulse``, ``-row-bound-random`` and ``-overflow-pool4`` to
``-pool16``, and at the top level ``ccl-registers``, ``-smoke``,
``-bad-descriptor``, ``-unmapped`` and ``-capacity-burst``. The
measurements and ``ccl-full-frame`` run directed jobs and are left out. The
unit tests of the label, statistics, run, output and register units take no
seed override, so a sweep would repeat one seed, and they are left out too.

``make regress-ccl SEEDS=32 JOBS=3`` (seeds 1 to 32) on the tests and RTL of
commit ``c4792c9`` gave 1,132 passed and 20 failed of 1,152 runs. Every
failure is ``ccl-uf-reset-pulse``, on 20 of its 32 seeds, and every one is a
concurrent assertion (a label request or free while ``tables_ready`` is low,
or a record not held until taken) at the clock edge that samples a reset of
one cycle. No record, count or flag differed from the model. The testbench
raises ``rst_n`` at that same edge, so the checkers' ``disable iff`` already
sees it high while their sampled values are still those before the reset. A
copy of the testbench that changes ``rst_n`` at the falling edge, with the
same number of reset edges, passed on all 20 seeds. The fault is in the
testbench, not the design. The union-find testbench now changes ``rst_n`` at
the falling edge, and ``make regress-ccl SEEDS=32`` of ``ccl-uf-reset-pulse``
and ``ccl-uf-reset`` alone then passed all 64 runs.

``make regress-ccl SEEDS=32 JOBS=3`` (seeds 1 to 32) on commit ``596330b``,
the RTL of the release, passed all 1,152 runs of the 36 tests in 50 minutes
of wall time on a machine shared with other jobs.

Not run
-------

* The CCL proofs of ``make formal`` are bounded or at small sizes, as the
  formal notes state. Conservation of the record sums is proved for one-row
  jobs only, and jobs with unions are checked in simulation.
* The gate-level runs (``make gls``) use zero delays, leave the macro
  models' words at X at start, and run five top-level tests. The bound
  checkers are not run on the netlist.
* The full statistics unit and the whole block do not route (see the CCL
  synthesis notes), so their timing after layout is not known.
