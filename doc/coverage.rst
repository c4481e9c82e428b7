Coswig-HIST coverage
====================

The simulator of ``make test`` counts no line or branch coverage, so ``make
coverage`` builds every testbench again under Verilator 5.052 and runs every
test of ``make test`` on it. The test commands are taken from a dry run of the
test targets, so each run has exactly the files, defines, parameters,
plusargs and seed of its ``make test`` counterpart. Tests that share their
compile arguments share one build. The bound checkers are compiled in, and
assertions are on.

Method
------

* Builds use ``--timing --assert --coverage-line --coverage-user
  --timescale 1ns/1ps -Wno-fatal``. No warning class is switched off. The
  warnings that remain (widths in testbench code) are left in each build log.
* The seed of a test is passed as ``+verilator+seed+N``.
* A test counts as passed on exit code 0 with ``CSW_TEST_RESULT PASS`` and no
  ``CSW_TEST_RESULT FAIL``, as in ``make test``. Only passing tests add their
  coverage. A testbench that does not build or run counts as failed.
* Coverage is merged with ``verilator_coverage`` per build (large and small)
  and over both. Unit tests count for the build whose parameters they use.
* A line is a source line of ``rtl/`` inside a statement block, and is covered
  when every block that holds it ran. A branch is an arm of ``if``, ``?:`` or
  ``case``. Points are merged over instances, so a lane's code counts as
  covered when any lane ran it. Generate branches of the other build are not
  elaborated and so are not counted.
* The target fails when a test failed or was not run, when the lines or the
  branches of either build or of both together are below 90%, or when an
  exclusion is malformed, matches no point, or was hit.

Results are written to ``build/coverage/report``: ``figures.txt`` (per file
and total), ``uncovered.txt``, ``cover_points.txt``, ``tests.txt`` and
annotated sources.

Results
-------

The figures below are from the ``make coverage`` run of ``make ci`` on
commit ``30129de``, 159 tests on 8 cores in about 17 minutes. 158 passed.
``top-small-measure-spectral`` failed as it does in ``make test`` (it is on
the known-issues list), so its coverage is not counted, and the target
passed.

=======  ================  ================
Build    Lines             Branches
=======  ================  ================
large    2523/2567, 98.3%  1541/1565, 98.5%
small    2522/2566, 98.3%  1377/1395, 98.7%
both     2524/2568, 98.3%  1256/1261, 99.6%
=======  ================  ================

The generated twiddle table (``csw_twiddle_rom.v``) holds 1,591 of the
lines and 528 of the branches, all covered. Without it, both builds together
reach 933 of 977 lines (95.5%) and 728 of 733 branches (99.3%).

Files below 90% in both builds together are ``csw_conflict_tree.v`` (1 of 27
lines) and ``csw_out_csa.v`` (1 of 15 lines). Their uncounted lines are in
constant functions and generate loops that run at elaboration only. In the
large build alone ``csw_bins.v`` has 55 of 68 branches (80.9%); the arms not
taken there are taken by the small build's runs, and both builds together
cover every branch of the file.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one line per excluded point with its
reason. It is empty: the figures above hold every point.

Cover points
------------

All 82 bins of the covergroups in ``csw_coverage`` were hit over both builds
(79 in the large build, 57 in the small one, whose four lanes and narrower
bus cannot reach some bins). Merges, bank conflicts and flush races are
internal. They are counted by the bound cover modules
``csw_cover_conflict_checker.sv`` and ``csw_cover_private_checker.sv``,
whose points and the tests that hit them are listed in the verification
plan.
