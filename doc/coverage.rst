Coswig-HIST coverage
====================

The simulator of ``make test`` counts no line or branch coverage, so ``make
coverage`` runs every test target of ``make test`` again with Verilator 5.052
in place of the simulator. Because the targets are the same, each run has
exactly the files, defines, parameters, plusargs and seed of its ``make
test`` counterpart. The bound checkers are compiled in, and assertions are
on. The figures come from the coverage tool's own merge and lcov output.

Method
------

* ``dv/coverage/sim.sh`` stands in for the simulator. It builds the
  testbench with ``--timing --assert --coverage-line --coverage-user
  --timescale 1ns/1ps -Wno-fatal`` and runs it with ``+verilator+seed+N``.
  Tests with the same compile arguments share one build. The two
  ``random-init`` tests use Verilator's own random initial state
  (``+verilator+rand+reset+2``). No warning class is switched off. The
  warnings that remain (widths in testbench code) are left in each build log.
* A test passes as in ``make test``: exit code 0 with ``CSW_TEST_RESULT
  PASS`` and no ``CSW_TEST_RESULT FAIL``. A testbench that does not build, or
  a run longer than 900 seconds, fails. The results are counted against the
  known-issues list as in ``make test``. Only passing tests add their
  coverage.
* ``verilator_coverage --write`` merges the passing tests of each build, and
  then both builds together. Unit tests count for the build whose parameters
  they use. Line and branch points lose their instance and module names
  before the merge, so every instance and parameter set of a source point
  adds up. A lane's code therefore counts as covered when any lane ran it.
* ``verilator_coverage --write-info`` writes each merge as an lcov tracefile.
  ``lcov --extract`` keeps ``rtl/``, and ``lcov --summary`` gives the
  figures. In this count a line is a source line inside a line or branch
  point, and it is hit when any point over it ran. A branch is a point on a
  source line that holds two or more points, such as the two arms of an
  ``if``. A ``case`` item alone on its line is a line only. Generate branches
  of the other build are not elaborated and so are not counted.
* The target fails when a test failed or was not run, when the lines or the
  branches of either build or of both together are below 90%, when an
  exclusion is malformed, matches no point or was hit, and when a tool, a
  data file or a figure of the summary is missing.

Results are written to ``build/coverage/report``: the tracefiles
(``large.info``, ``small.info`` and ``both.info``), the lcov summaries and
per-file lists, sources annotated by ``verilator_coverage --annotate``, and
``cover_points.txt``.

Results
-------

The figures below are from ``make coverage`` on commit ``48518f1``, in the
run of ``.ci/run``, where 168 of the 169 tests passed. On commits
``5444cb6`` and ``746bef6``, before the fetch and private changes of the
last RTL read, 162 of 163 tests passed and the branch figures were 868/879
(large), 854/877 (small) and 871/879 (both), with the same line figures.
``top-small-measure-spectral`` failed as it does in ``make test`` (it is on
the known-issues list), so its coverage is not counted, and the target
passed.

=======  ================  ==============
Build    Lines             Branches
=======  ================  ==============
large    3400/3445, 98.7%  866/876, 98.9%
small    3392/3442, 98.5%  852/874, 97.5%
both     3402/3446, 98.7%  869/876, 99.2%
=======  ================  ==============

Files below 90% in both builds together are ``csw_conflict_tree.v`` (1 of 27
lines, 0 of 4 branches) and ``csw_out_csa.v`` (1 of 15 lines, 0 of 2
branches). Their uncounted lines are in constant functions and generate
loops that run at elaboration only. In the small build alone ``csw_bins.v``
has 31 of 38 branches (81.6%). The arms not taken there are taken by the
large build's runs, and both builds together cover every branch of the file.
The generated twiddle table (``csw_twiddle_rom.v``) holds 1,591 of the
lines, all covered, and no branch, because each of its ``case`` items stands
on a line of its own.

Change of the figures
~~~~~~~~~~~~~~~~~~~~~

Up to commit ``87d237b`` the figures came from a script of our own. We ran
that script and the present one on the same data, that of ``make coverage``
on commit ``914bed9`` (161 tests, 160 passed). That commit's target left out
the three ``formal-sim`` tests, which were then run by their test targets
with the same settings.

=======  ==================  ================  ==================  ===============
Build    Lines, own script   Lines, lcov       Branches, own       Branches, lcov
=======  ==================  ================  ==================  ===============
large    2543/2587, 98.3%    3400/3445, 98.7%  1549/1573, 98.5%    868/879, 98.7%
small    2542/2586, 98.3%    3392/3442, 98.5%  1385/1403, 98.7%    854/877, 97.4%
both     2544/2588, 98.3%    3402/3446, 98.7%  1264/1269, 99.6%    871/879, 99.1%
=======  ==================  ================  ==================  ===============

The counts differ for three reasons:

* lcov also counts the lines of branch points, and takes a line as hit when
  any point over it ran. Our script counted only the lines of statement
  blocks, and took a line as hit when every block holding it ran.
* lcov counts as branches only the points that share a line, so the 528
  ``case`` items of the twiddle table are lines now.
* Our script kept the module names of parameter sets apart within a build, so
  a unit test with other parameters gave a second set of branch points. That
  is why its branch totals per build were larger than over both builds.

The limit of 90% and the failure rules are unchanged.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one line per excluded point:
``FILE LINE TYPE OBJECT BUILD REASON``, where ``TYPE`` and ``OBJECT`` are the
point's type (``line`` or ``branch``) and object (``block``, ``if``,
``else``, ``case`` and so on) in the coverage data, and ``BUILD`` is
``large``, ``small`` or ``both``. The list is empty: the figures above hold
every point.

Cover points
------------

``verilator_coverage --report`` writes the covergroup bins and the cover
properties of both builds together to ``cover_points.txt``. The bins now
include those of the two bound cover modules (``csw_cover_conflict_checker``
and ``csw_cover_private_checker``) next to those of ``csw_coverage``, so
there are 173 of them instead of 82.

Every cover point is part of the target. ``report.sh`` adds up the hits of
each covergroup bin and each cover property over both builds and every
instance, and fails on a point that no test hit unless
``dv/coverage/cover_waivers.txt`` gives its reason. It also fails on a waiver
whose point was hit or does not exist. A covergroup bin is named
``covergroup.coverpoint.bin`` and a cover property by its file and label
(``csw_cover_private_checker.sweep_pass_dropped``).

In the run above 169 of the 173 bins were hit. The four others are bins of
three crosses of the cover modules, and none can occur, so each is waived:

* ``merge_cg.largest_side_cross``, two bins, a largest group of one lane with
  one side class merged or with both. A merged side class is a group of two
  lanes or more.
* ``queue_cg.full_reason_cross``, a lane held by a full queue in a cycle in
  which no bank queue holds eight entries. A queue has no free entry only
  when it holds eight and is not popped.
* ``race_cg.kind_offset_cross``, an end flush at offset 1 (``offset[0]``).
  The marker takes a cycle.

Over both builds and all instances, 210 of the 214 points were hit and the
four above were waived (``make coverage`` on commit ``48518f1``, in the run
of ``.ci/run``). The point added since commit ``746bef6`` is
``csw_bins_formal.cover_update_addr``, the shared bin harness's cover of an
update at each address of each bank, one label over its eight instances.

Counted per instance, 79 of the 92 cover properties were hit on commit
``48518f1``. The
cover modules bound into the top-level design missed six in both builds:
``bank_ready_low_waiting``, ``lane_held_by_full_queue`` and
``marker_waiting_for_room`` of the conflict module, and
``sweep_pass_dropped``, ``threshold_at_end_flush_read`` and
``threshold_with_sweep_flush`` of the private module. The same modules hit
all six in the unit tests of csw_conflict and csw_private. The last miss is
``cover_read_clamped`` of the 48-bit harness (``u_wide``) in the simulation
of the shared bin unit's formal harness.
