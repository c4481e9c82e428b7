Formal proofs
=============

We prove the private bin unit at small size with SymbiYosys. The harness
(``formal/csw_private_formal.sv``) instantiates csw_private with two lanes,
eight private bins and sixteen shared bins, leaves every input free under the
rules below, and keeps ghost accounts of every weight. Each property is a
clocked ``assert property`` of one expression, the only form the open flow
proves, so the same file runs unchanged in the simulator.

``make formal`` runs every task listed in ``formal/formal.mk``. A task passes
only when SymbiYosys reports PASS. A failed assertion, an elaboration error or
the 300-second time-out of a task fails the target.

Accounts
--------

The harness keeps one account per private bin and one per side bin
(underflow, overflow):

* ``entered`` adds the weight of every valid lane of a data beat accepted on
  ``upd_*``;
* ``left`` adds the weight of every valid lane of a data beat taken from
  ``acc_*``, whether it is a pass-through update, a threshold flush or a word
  flush.

The per-cycle form adds what is held inside the unit. For each bin this is
the lane arrays (with the write of stage 3 applied), pixel weights at stages
1 and 2, threshold-flush values at stages 3 to 5, the word-flush reads at
stage 3, the flush tree at stages 4 and 5, direct and side updates in the op
pipeline, and the entries of the output FIFO.

Properties
----------

=======================  ==================================================  ============
Property                 Meaning                                             Task
=======================  ==================================================  ============
``assert_job_complete``  when a marker leaves, every weight that entered     job
                         before it has left, exactly once (one marker is
                         picked freely by ``watch_start``)
``assert_marker_empty``  a marker beat carries no lanes                      job
``assert_race_older``    a word flush takes the sum of a pixel op one        job
                         stage ahead on the same word
``assert_race_younger``  a pixel op one stage behind a word flush on the     job
                         same word starts again from 0
``assert_marker_order``  at most eight markers are inside the unit           job
``assert_progress``      with ``acc_ready`` high, a waiting marker leaves    job
                         within 24 cycles
``assert_conserved``     every cycle, ``entered`` equals ``left`` plus what  held
                         the unit holds, per bin
``assert_init_quiet``,   supporting invariants: nothing moves during the     job, held
``assert_range``,        clear after reset, stored values stay below the
``assert_fifo_pointers``,  threshold, FIFO pointers agree with the level, and
``assert_credits``       the output credits never overbook the FIFO
=======================  ==================================================  ============

Input rules
-----------

* Reset is asserted in the first cycle and may return in any later cycle.
* ``upd_*`` holds valid and payload stable until accepted.
* ``job_push`` comes only with ``job_ready``, and the sweep period is 0 to 3,
  so sweeps start within the run.
* A lane has at most one side bit, and every bin is below 8. Direct jobs are
  held to the private bin range so that one account covers both paths.
* Weights are -1, 0 or +1, and the accounts are 10 bits wide. Over a run of
  under 128 cycles no bin can move by 512, so a lost or doubled weight always
  shows in the low bits.

Results
-------

=========  ===========================  =====  ============  ======================
Task       Engine                       Depth  Run time      Result
=========  ===========================  =====  ============  ======================
job        abc bmc3                     14     about 10 s    pass (bounded)
held       smtbmc yices                 12     over 6 min    undecided at step 9
=========  ===========================  =====  ============  ======================

Both tasks are bounded model checks. Reset and the clear of the four private
words take the first five cycles, so the job task covers nine cycles of
traffic: a marker with a short end flush, sweeps of period 1 to 3, and the
flush race at one stage of spacing. At depth 15 the solver did not finish
within four minutes.

The held task is kept in ``formal/csw_private.sby`` but is not part of
``make formal``. Steps 0 to 8 pass, but step 8, the first cycle in which a
pixel op can write back, alone took about four and a half minutes, and step 9
had no result after six. It runs with ``make formal-extra``, where its
300-second time-out makes it fail.

What is left out
----------------

* No unbounded proof. k-induction was not tried to the end, and the
  per-cycle account that it needs did not close even as a bounded check.
* The threshold flush is never reached. With weights of magnitude 1 a bin
  needs 2^22 updates to cross the threshold, far beyond any depth here.
* The progress bound of 24 cycles cannot be violated within depth 14, so
  ``assert_progress`` is checked but not yet shown.
* csw_conflict (conservation per set and bin, order of entries and markers
  per bank, markers entering every bank in one cycle) and csw_bins (the value
  after drain and forwarding at every spacing) have no harness yet. Both
  elaborate at their small sizes (LANES 2, BANKS 2, SHARED_BINS 8).
* The properties have not yet been run in the simulator. Without ``FORMAL``
  the harness passes Verilator's lint, and its assumptions become assertions
  there, but it still needs a testbench that drives inputs within the rules
  above.
