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

The figures below are from one ``make coverage`` run, which took 19 minutes
on 8 cores while the machine carried other work. Of 132 tests, 99 passed
and 33 failed, so the figures hold the coverage of the passing tests only
and the target fails.

=======  ================  ================
Build    Lines             Branches
=======  ================  ================
large    2527/2566, 98.5%  1420/1448, 98.1%
small    2525/2567, 98.4%  1420/1452, 97.8%
both     2530/2569, 98.5%  1298/1318, 98.5%
=======  ================  ================

Files below 90% in both builds together are ``csw_bins_bank.v`` (branches
87.5%) and ``csw_conflict_tree.v`` (lines 3.7%). The uncounted lines of
``csw_conflict_tree.v`` are in constant functions that are evaluated at
elaboration only.

Every failure is an assertion of the bins checker that fails under Verilator
only:

* ``csw_bins_checker.sv`` line 64, ``assert_payload_stable``, in all ten bins
  unit tests.
* ``csw_bins_checker.sv`` line 106, ``assert_release_clears``, for set 1 in
  the top-level tests ``hist-random``, ``hist-offsets``, ``hist-tiles``,
  ``hist-full-bins``, ``hist-hazard``, ``write-stall``, ``mixed``,
  ``read-error``, ``write-error`` and ``reset`` of both builds,
  ``hist-sweep`` of the large build and ``descriptor-reuse`` and
  ``measure-spectral`` of the small build.

Both properties use a wire declared inside a generate loop of the checker
(``payload`` and ``released``). With the expression written into the property
instead, the bins unit tests pass under Verilator, so the checker must be
changed before these tests add their coverage.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one line per excluded point with its
reason. It is empty. Nothing is excluded while testbenches fail, because the
uncovered code cannot be judged unreachable from an incomplete run.

Cover points
------------

Of the 82 bins of the covergroups in ``csw_coverage``, 71 were hit over both
builds (68 in the large build, 54 in the small one). The bins not hit are the
read error and the write error of a job, more than the ``several`` tile
count, and the odd first-byte offsets from 17 to 31. The tests that cover
them (``read-error``, ``write-error``, ``hist-tiles``, ``hist-offsets``)
failed under Verilator, so their samples are not counted. Merges, bank
conflicts and flush races have no cover point at the ports.
