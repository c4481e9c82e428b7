Coverage
========

The simulator of ``make test`` counts no line or branch coverage, so ``make
coverage`` runs every test target of ``make test`` again, those of Coswig-HIST
and of Coswig-CCL, with Verilator 5.052 in place of the simulator. Because
the targets are the same, each run has exactly the files, defines,
parameters, plusargs and seed of its ``make test`` counterpart. The bound
checkers are compiled in, and assertions are on. The figures come from the
coverage tool's own merge and lcov output, and each block is gated on its
own tests: at least 90% of the lines and 90% of the branches of its RTL, and
every cover point of its testbenches and checkers hit or waived with a
reason.

Method
------

* ``dv/coverage/sim.sh`` stands in for the simulator. It builds the
  testbench with ``--timing --assert --coverage-line --coverage-user
  --timescale 1ns/1ps -Wno-fatal`` and runs it with ``+verilator+seed+N``.
  Tests with the same compile arguments share one build. The
  ``random-init`` tests use Verilator's own random initial state
  (``+verilator+rand+reset+2``). No warning class is switched off. The
  warnings that remain (widths in testbench code) are left in each build log.
* A test passes as in ``make test``: exit code 0 with ``CSW_TEST_RESULT
  PASS`` and no ``CSW_TEST_RESULT FAIL``. A testbench that does not build, or
  a run longer than 900 seconds, fails. The results are counted against the
  known-issues list as in ``make test``. Only passing tests add their
  coverage.
* ``verilator_coverage --write`` merges the passing tests of each build. The
  HIST block has two builds, large and small, which are then merged
  together. Unit tests count for the build whose parameters they use. The
  CCL block has one build. Line and branch points lose their instance and
  module names before the merge, so every instance and parameter set of a
  source point adds up. A lane's code therefore counts as covered when any
  lane ran it.
* ``verilator_coverage --write-info`` writes each merge as an lcov tracefile.
  ``lcov --extract`` keeps ``rtl/``, and ``lcov --summary`` gives the
  figures. In this count a line is a source line inside a line or branch
  point, and it is hit when any point over it ran. A branch is a point on a
  source line that holds two or more points, such as the two arms of an
  ``if``. A ``case`` item alone on its line is a line only. Generate branches
  of the other build are not elaborated and so are not counted.
* The target fails when a test failed or was not run, when the lines or the
  branches of the CCL block, of either HIST build or of both HIST builds
  together are below 90%, when an exclusion is malformed, matches no point
  or was hit, and when a tool, a data file, a block's merge or a figure of
  its summary is missing or cannot be read.

Blocks and shared files
-----------------------

A test counts for Coswig-CCL when its name begins with ``ccl-``. These are
the unit tests of the CCL units, the union-find testbench
(``ccl-uf-*``), the top-level tests and the model self-test. Every other
test counts for Coswig-HIST. A test that compiles CCL RTL under another name
fails the report, so that a new test cannot add to the wrong block.

The FIFO, skid buffer and RAM wrappers of ``rtl/common`` and the fetch unit
(``csw_fetch.v``, ``csw_fetch_align.v``) are in the file lists of both
blocks, and they count in both. Each block's figure takes them from its own
runs only. Each block ships alone with its own file list and its own
parameters for these units, so a shared file must be covered by the tests of
the block it ships with. A line that only the other block's tests reach is
not counted as covered.

Report
------

Each block has its own folder under ``build/coverage/report``, ``hist`` and
``ccl``. It holds ``summary.txt`` (the block's figures and failures as the
target prints them), ``tests.txt`` (the passing tests that were counted),
the tracefiles and per-file lists of each build, the sources annotated by
``verilator_coverage --annotate``, and the cover point files below. Every
printed figure names its block and build, for example::

  Coswig-HIST both builds together, lines 3402/3446, 98.7%
  Coswig-CCL, branches 599/600, 99.8%

Results
-------

The figures below are from ``make coverage`` on commit ``33f2658``, in the
run of ``.ci/run``, where 268 of the 269 tests passed.
``top-small-measure-spectral`` failed as it does in ``make test`` (it is on
the known-issues list), so its coverage is not counted, and the target
passed.

=================  ================  ==============
Coswig-HIST        Lines             Branches
=================  ================  ==============
large build        3409/3454, 98.7%  860/870, 98.9%
small build        3401/3451, 98.6%  846/868, 97.5%
both builds        3411/3455, 98.7%  863/870, 99.2%
=================  ================  ==============

Files below 90% in both builds together are ``csw_conflict_tree.v`` (1 of 27
lines, 0 of 4 branches) and ``csw_out_csa.v`` (1 of 15 lines, 0 of 2
branches). Their uncounted lines are in constant functions and generate
loops that run at elaboration only. In the small build alone ``csw_bins.v``
has 31 of 38 branches (81.6%). The arms not taken there are taken by the
large build's runs, and both builds together cover every branch of the file.
The generated twiddle table (``csw_twiddle_rom.v``) holds 1,591 of the
lines, all covered, and no branch, because each of its ``case`` items stands
on a line of its own.

The CCL figures count the ``ccl-`` tests and the simulations of the CCL
formal harnesses, 98 tests in all.

=================  ================  ==============
Coswig-CCL         Lines             Branches
=================  ================  ==============
ccl build          1431/1435, 99.7%  592/593, 99.8%
=================  ================  ==============

The figure includes the shared files, which the CCL tests cover in full
except one line of ``csw_fetch.v`` (the default arm of the read address
state case). The other misses are in ``csw_ccl_walk.v``: the default arm of
the walk's state case, which no reset or transition reaches, and the
register that holds a row-end request while the label unit is busy (two
lines and one branch), which the label unit never is at a row end.

Up to commit ``87d237b`` the HIST figures came from a script of our own,
which counted differently. lcov also counts the lines of branch points and
takes a line as hit when any point over it ran, it counts as branches only
the points that share a line, and it adds up the parameter sets of a file.
On the same data (commit ``914bed9``) the old script gave 98.3% of the lines
and 98.5% (large), 98.7% (small) and 99.6% (both) of the branches. The limit
of 90% and the failure rules are unchanged.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one line per excluded point:
``FILE LINE TYPE OBJECT BUILD REASON``, where ``TYPE`` and ``OBJECT`` are the
point's type (``line`` or ``branch``) and object (``block``, ``if``,
``else``, ``case`` and so on) in the coverage data, and ``BUILD`` is
``large``, ``small``, ``both`` (the two HIST builds) or ``ccl``. The list is
empty: the figures above hold every point.

Cover points
------------

The cover points are the covergroup bins and the cover properties that the
tests of a block compiled. ``report.sh`` adds up the hits of each point over
every instance and every test of the block (both builds for HIST), and fails
on a point that no test of the block hit unless
``dv/coverage/cover_waivers.txt`` gives its reason. It also fails on a waiver
whose point was hit in every block that has it or does not exist.

A point is named by the file that declares it, without its extension, then
by its covergroup, coverpoint and bin, or by its cover property label. The
top-level testbenches of both blocks declare a ``job_cg`` and a
``burst_cg``, and the union-find testbench a ``row_cg`` and a ``job_cg``, so
the file keeps them apart (``csw_tb_pkg.job_cg.mode_cp.auto_0``,
``csw_ccl_tb_pkg.job_cg.kind_cp.clean``,
``csw_ccl_uf_tb.job_cg.overflow_cp.auto_1``,
``csw_ccl_walk_checker.stack_depth_16``). The simulator names a covergroup
of a class ``__vlAnonCG_`` and its name, and the report drops that prefix.
It also numbers the bins of an array by position from 0, not by value, so
``burst_cg.records_cp.records[1]`` is a burst of two records.
``cover_points.txt`` holds the simulator's own summary of each block's
points, ``cover_hits.txt`` the hits of each point, and ``cover_missed.txt``
the points never hit, each marked waived or not.

Over both HIST builds and all instances, 210 of the 214 points were hit
(``make coverage`` on commit ``48518f1``, in the run of ``.ci/run``). The four
others are bins of three crosses of the bound cover modules, and none can
occur, so each is waived:

* ``csw_cover_conflict_checker.merge_cg.largest_side_cross``, two bins, a
  largest group of one lane with one side class merged or with both. A
  merged side class is a group of two lanes or more.
* ``csw_cover_conflict_checker.queue_cg.full_reason_cross``, a lane held by a
  full queue in a cycle in which no bank queue holds eight entries. A queue
  has no free entry only when it holds eight and is not popped.
* ``csw_cover_private_checker.race_cg.kind_offset_cross``, an end flush at
  offset 1 (``offset[0]``). The marker takes a cycle.

Counted per instance, 79 of the 92 HIST cover properties were hit on commit
``48518f1``. The cover modules bound into the top-level design missed six in
both builds: ``bank_ready_low_waiting``, ``lane_held_by_full_queue`` and
``marker_waiting_for_room`` of the conflict module, and
``sweep_pass_dropped``, ``threshold_at_end_flush_read`` and
``threshold_with_sweep_flush`` of the private module. The same modules hit
all six in the unit tests of csw_conflict and csw_private. The last miss is
``cover_read_clamped`` of the 48-bit harness (``u_wide``) in the simulation
of the shared bin unit's formal harness.

Over the CCL tests, 243 of the 253 points were hit on commit ``33f2658``.
Ten are cross bins that cannot occur, and each is waived:

* ``csw_ccl_tb_pkg.burst_cg.records_offset_cross``, six bins, a write burst
  of two records from offset 192, of three from 128 or 192, and of four from
  64, 128 or 192. Each would cross a 256-byte boundary, which no burst may
  do.
* ``csw_ccl_tb_pkg.job_cg.capacity_filter_cross``, four bins, a capacity met
  or exceeded by a job that found no blob (``nothing``) or whose blobs were
  all filtered (``all``). A met or exceeded capacity needs a kept record.

Two cover properties of the walk checker had never been hit. The first,
a stack top still being fetched while the walk runs, is a state that a proof
in ``make formal`` shows cannot occur, so the walk no longer waits for it and
the checker asserts ``stack_top_cached`` in its place. The second,
``csw_ccl_walk_checker.alloc_waits_for_label``, an allocation that waits for
a freed label on its way through the free-label FIFO, is required by the
overflow rule and is reached by ``ccl-uf-label-wait-*``. The walk's design
notes give both arguments.

Run time
--------

``make coverage`` is mostly build-bound. Most runs take seconds, while every
distinct set of compile arguments is a build of its own, and the CCL tests
need about 70 builds, most of them for the parameters of the union-find and
unit testbenches.

In the run of ``.ci/run`` on commit ``dc2a13b``, on eight cores shared with
other jobs, lint, test, elab and coverage of both blocks together took about
35 minutes. The longest run is ``ccl-full-frame``, about 8 minutes under
Verilator with coverage, so it starts first. ``make coverage`` was not timed
alone or on an idle machine.

No test is left out to save time. The three top-level testbenches, the
largest builds, start first.
