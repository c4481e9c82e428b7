Formal proofs
=============

We prove the private bin, conflict, shared bin and fetch units at small size
with SymbiYosys, and the first three together in one joint harness. Each harness instantiates its unit, leaves every input free under
the rules below, and keeps ghost accounts of every weight. Each property is a
clocked ``assert property`` of one expression, the only form the open flow
proves, so the same file runs unchanged in the simulator.

=====================================  ==========================================
Harness                                Unit and size
=====================================  ==========================================
``formal/csw_private_formal.sv``       csw_private, 2 lanes, 8 private bins,
                                       16 shared bins, 3-bit private values
``formal/csw_conflict_formal.sv``      csw_conflict, 2 lanes, 2 banks, 8 shared
                                       bins, 3-bit update weights
``formal/csw_bins_formal.sv``          csw_bins, 2 lanes, 2 banks, 8 shared bins,
                                       64-bit data bus, 4-bit weights, 6-bit bins
``formal/csw_joint_formal.sv``         csw_private, csw_conflict and csw_bins
                                       together, 2 lanes, 8 private bins, 2 banks,
                                       8 shared bins, 64-bit data bus
``formal/csw_fetch_formal.sv``         csw_fetch, 2 lanes, 64-bit data bus, up to
                                       4 bursts in memory
=====================================  ==========================================

``make formal`` runs every task listed in ``formal/formal.mk``, in parallel.
A task passes only when SymbiYosys reports PASS and the Yosys logs of its
model pass two checks:

* The Yosys check pass reports no problem. A net with two drivers, or a
  driver that conflicts with a constant, is such a problem.
* The cell statistics of the backend log (``design_smt2.log`` or
  ``design_aiger.log``) count at least one ``$assert`` in a prove or bmc
  task, and at least one ``$cover`` in a cover task. A proof with no
  assertion left in its model passes in SymbiYosys while checking nothing.

A failed assertion, an elaboration error, the 600-second time-out of a task,
a log without the check result or the statistics, or an unknown mode fails
the target. The result line of each task gives its mode and counts, for
example ``PASS csw_bins.prove (prove, 13 asserts, 0 covers)``. On eight
cores the 25 tasks of the target took about two minutes on commit
``5444cb6``, in the run of ``.ci/run``. In the run of ``.ci/run`` on commit
``746bef6``, with a load average of about 30 from other jobs, they took
about seven minutes, and the slowest came close to the 300-second time-out
that tasks had then (``csw_joint.sums`` 292 s, ``csw_joint.reach`` 275 s and
``csw_fetch.walk`` 272 s). The time-out is now 600 seconds, so a loaded or
two-core machine does not fail a task that would pass, and no depth changed.
With the two checks, all 25 passed
on commit ``193fcf2`` (``make formal``, six tasks at a time on a machine
shared with other jobs, 3 minutes 8 seconds). The only Yosys warnings in
their logs were those of the abc flow of the account task, which treats the
free inputs of the harness as ``$anyseq``.

Private bin unit
----------------

Harness
~~~~~~~

The harness (``formal/csw_private_formal.sv``) instantiates csw_private with
two lanes, eight private bins and 16 shared bins, and lowers the value widths
through the unit's parameters:

=======================  ========  ======  ====================================
Parameter                Harness   Unit    Effect in the harness
=======================  ========  ======  ====================================
``PRIV_WIDTH``           3         24      private bins hold -4 to 3
``PRIV_THRESHOLD_LOG2``  1         22      a bin is flushed once it leaves -1 to 1
``WEIGHT_WIDTH``         2         17      weights are -2 to 1, every value free
``UPDATE_WIDTH``         4         28      derived, ``PRIV_WIDTH`` plus 1
=======================  ========  ======  ====================================

We chose these widths so that every kind of flush happens within a few
cycles. The threshold bit sits just below the top bit, as in the unit, and
the weight has one bit more than the threshold bit's index, the widest the
threshold test allows. Two updates of one bin can therefore cross the
threshold (1 and 1, or -1 and -1), a single update of -2 crosses it at once,
and the reach task finds a crossing in step 8, three cycles after the
clear. With the sweep period held to 0 to 3, a
sweep pass starts at most three cycles after a private job's context
arrives, and again every period. The shared bin clamp belongs to the shared bin
unit and is not part of this harness.

One bin is watched, picked freely at the start of the proof and then fixed
(``watch_bin``), so a proof covers every bin. The accounts are the eight
private bins and the two side bins (8 for underflow, 9 for overflow). Each
account is 3 bits wide and compared modulo 8. A single lost or doubled value
is -4 to 3, so it always shows. Histogram counts are weights of 1, one case
of the free weights. We first ran the harness at 4-bit values and 4-bit
accounts, where the induction steps of the FIFO account and the ledger did
not finish within five minutes.

Accounts
~~~~~~~~

``balance_reg`` adds the weight of every valid lane of a data beat accepted on
``upd_*`` that counts to the watched bin, and takes off every such lane of a
data beat taken from ``acc_*``. Besides this total, the harness keeps one
account per place, moved by what enters and leaves that place:

* each lane: pixel weights in at issue, word flush reads out at stage 3,
  threshold flush values out at stage 5;
* the op pipeline: direct updates and side lanes in at issue, out at stage 5;
* the flush tree: the word flush reads of both lanes in, the sum out at stage 5;
* the output FIFO: the pushed beat in, the popped beat out.

What a place holds is read from the unit. A lane holds the array value of the
bin with the write of stage 3 applied, pixel weights at stages 1 and 2,
threshold flush values at stages 3 to 5 and a word flush read at stage 3. The
op pipeline holds its direct and side lanes, the tree its partial sums at
stage 4 and its sum at stage 5, the FIFO its occupied entries.

Properties
~~~~~~~~~~

=============================  ================================================  ==========
Property                       Meaning                                           Task
=============================  ================================================  ==========
``assert_lane_accounts``       per lane, the account equals what the lane        lanes
                               holds (zero during the clear after reset)
``assert_race_flush_pixel``    a pixel op one, two or three stages behind a      lanes
                               word flush of its word starts again from 0
``assert_race_pixel_flush_*``  a word flush one (``_1``), two (``_2``) or        lanes
                               three (``_3``) stages behind a pixel op on its
                               word reads the value that op wrote, 0 after a
                               threshold flush
``assert_pipe_account``        the op pipeline account equals its lanes          stages
``assert_issue_flow``          an accepted data beat brings exactly what enters  stages
                               the lanes and the op pipeline
``assert_output_flow``         a pushed beat carries exactly what leaves the     stages
                               lanes, op pipeline and tree at stage 5
``assert_tree_account``        the tree account equals its partial sums          tree
``assert_fifo_account``        the FIFO account equals its occupied entries      fifo
``assert_ledger``              the total equals the sum of the place accounts    ledger
``assert_conserved``           the total equals what the unit holds              total
``assert_init_balance``        the total is zero during the clear after reset    total
``assert_job_complete``        when a marker leaves, every weight that entered   job
                               before it has left, exactly once (one marker is
                               picked freely by ``watch_start``)
``assert_marker_empty``        a marker beat carries no lanes                    job
``assert_marker_order``        at most eight markers are inside the unit         job
``assert_progress``            with ``acc_ready`` high, a waiting marker leaves  job
                               within 16 cycles
=============================  ================================================  ==========

The supporting invariants are proved on their own in the pipeline task, with
nothing assumed, and then taken as assumptions by the account tasks and the
job task:

* ``assert_init_quiet``: during the clear after reset no op is in flight, the
  FIFO is empty, no end flush runs and the cleared words hold 0;
* ``assert_aligned``: every lane's stage flags, words, halves and weights
  match the op pipeline;
* ``assert_reads``: the RAM read of stage 1, with the write of stage 4
  applied, and the read of stage 2, with the writes of stages 5 and 4
  applied, equal the array word, so the forwarded value of stage 2 is the
  array word with the write of stage 3 applied;
* ``assert_range``, ``assert_flush_range``: stored values and values in
  flight to the array lie in -1 to 1, and flush sums fit ``UPDATE_WIDTH``;
* ``assert_fifo``: FIFO pointers agree with the level, and the credits never
  overbook the FIFO;
* ``assert_end_held``: during an end flush the marker is held at the input.

Exactly-once counting at a flush follows from the lane accounts. A threshold
flush takes the bin's whole value out of the lane and writes 0, a word flush
takes it into the tree and writes 0, and a pixel op meeting either at any
spacing adds its weight to what is left. Once the lane, pipeline, tree and
FIFO accounts and the ledger hold, ``assert_conserved`` follows, because the
places cover all that the unit holds.

Input rules
~~~~~~~~~~~

* Reset is asserted in the first cycle and may return in any later cycle.
* ``upd_*`` holds valid and payload stable until accepted.
* ``job_push`` comes only with ``job_ready``, and the sweep period is 0 to 3.
* A lane has at most one side bit, and every bin is below 8. Direct jobs are
  held to the private bin range so that one account covers both paths.
* ``watch_bin`` is below 10 and never changes.

Results
~~~~~~~

==========  ===============  ===============  ============  =======================
Task        Engine           Depth            Run time      Result
==========  ===============  ===============  ============  =======================
pipeline    smtbmc yices     k-induction, 2   about 12 s    pass (unbounded)
lanes       smtbmc bitwuzla  k-induction, 2   about 18 s    pass (unbounded)
stages      smtbmc bitwuzla  k-induction, 2   about 13 s    pass (unbounded)
tree        smtbmc yices     k-induction, 2   about 10 s    pass (unbounded)
fifo        smtbmc bitwuzla  k-induction, 2   about 43 s    pass (unbounded)
ledger      smtbmc bitwuzla  k-induction, 2   about 18 s    pass (unbounded)
ledgerwide  smtbmc bitwuzla  k-induction, 2   about 147 s   pass (unbounded)
total       smtbmc yices     10               about 53 s    pass (bounded)
job         smtbmc bitwuzla  16               about 25 s    pass (bounded)
deep        smtbmc bitwuzla  18               about 128 s   pass (bounded)
reach       smtbmc yices     20               about 16 s    all five reached
==========  ===============  ===============  ============  =======================

The run times were measured with ``make formal-csw_private.TASK`` on commit
``1fcee62``, ten tasks at once on eight cores shared with other jobs, and for
ledgerwide on commit ``5f562a0`` alone. The deep and ledgerwide tasks run with
``make formal-extra``, because they came close to the 300-second time-out
that every task had then, in earlier runs on busier cores (225 s and 202 s). The others are in ``make
formal``.

The pipeline, lanes, stages, tree, fifo, ledger and ledgerwide tasks hold
for every reachable state. The place accounts, the flows and the race
properties are proved with the supporting invariants assumed, and those
invariants are proved in the pipeline task with nothing assumed. The ledger
relates only the harness's own accounts, moved by the two flows. The ledger
task proves it with 2-bit accounts, and the ledgerwide task with 3-bit
accounts and the two flows, proved in the stages task, taken as given. With
3-bit accounts and the flows left to the solver, its induction step did not
finish within five minutes. At 4-bit values yices had no result on the lane
and op pipeline accounts after three minutes, which is why those tasks use
bitwuzla. Together the place accounts and the ledger give
``assert_conserved`` for every state, because the places cover all that the
unit holds. A task asserting all of them at once did not finish within five
minutes, so that last step is not checked by the tool.

Reset and the clear of the four private words take steps 0 to 4, so a
bounded task of depth N covers N - 5 cycles of traffic. The total task, at
depth 10, covers pixel ops, sweeps and the first threshold crossing at stage
2, but not its flush leaving the unit. Step 10 alone took over three
minutes. The job task, at depth 16, covers a crossing that races a sweep flush
of its word (step 9) and the end flush that follows it (step 11,
``cover_race_end_flush``). The deep task, at depth 18, also covers the
marker of that job leaving (step 17, ``cover_race_end``).

Reached states
~~~~~~~~~~~~~~

The reach task finds a trace for each cover property:

==========================  ==================================================  ====
Cover                       State                                               Step
==========================  ==================================================  ====
``cover_hot_sweep``         a threshold crossing while a sweep pass is pending  8
``cover_sweep_race``        a threshold crossing with a sweep flush of its      9
                            word one to three stages away
``cover_race_end_flush``    after such a race, an end flush is issued           11
``cover_crossing``          a threshold flush value at stage 5                  11
``cover_race_end``          after such a race and its end flush, the marker     17
                            that closes the job leaves the unit
==========================  ==================================================  ====

In the trace of ``cover_race_end``, lane 1 adds 1 twice to bin 7, and the
second update crosses the threshold. A sweep flush of word 3 is issued one
cycle behind it and reads the 0 that the crossing wrote. The marker arrives
in the next cycle, the end flush covers word 2, and the marker leaves in
step 17.

What is left out
~~~~~~~~~~~~~~~~

* Inside ``make formal`` the ledger is proved modulo 4 only, so there
  ``assert_conserved`` follows for every state modulo 4. The 3-bit proof,
  and with it conservation modulo 8, is in the ledgerwide task outside the
  target.
* ``assert_progress`` states 16 cycles. Depth 16 allows waits of about ten
  cycles, and the simulation below saw at most 11, so the bound is checked
  but never approached in the proof. It is not proved for every state. The
  bound checker of the unit asserts the same rule at full size, with a bound
  of ``PRIV_BINS/2 + 16`` cycles, in every unit and top-level test. The 26
  private unit tests and the hist-private, hist-sweep and hot-bin tests of
  both builds pass with it.
* Job completion, marker order and empty markers are bounded, at depth 16
  in ``make formal`` and 18 outside it.
* The accounts compare sums, so two errors on one bin in one cycle that
  cancel (a value lost on one lane and the same value doubled on the other)
  would not show.
* The sums of the accounts name lanes 0 and 1, so the harness runs at two
  lanes only.

Conflict unit
-------------

The proofs run the harness (``formal/csw_conflict_formal.sv``) at two lanes,
two banks and eight shared bins with ``PRIV_WIDTH`` set to 2. Update weights
are then 3 bits wide (-4 to 3) and merged weights 4 bits wide, so every
weight can be left free. Every carry of the merge tree and the stage B zero
test on the whole merged weight are within the proofs, and the bank outputs
have the widths that the narrow shared bin harness takes.

The harness watches one account, chosen freely at the start of the proof
(``watch_set``, ``watch_account``) and fixed for the run. The accounts are
the eight shared bins and the two side bins of each set.

* A value lane of a data beat accepted on ``acc_*`` adds its weight to the
  account of its bin, and a side lane to its side bin. The set is the parity
  of the markers accepted before the beat.
* An entry taken from ``bank_*`` takes its weight off bin
  ``{bank_addr, bank}`` of its ``bank_set``, and a side update on
  ``side_*`` takes its weight off its side bin of ``side_set``.
* What the unit holds is split by stage: the skid buffer (both entries),
  the head lanes of stage B as carry-save pairs, stage C, the side output
  register, and the occupied slots of each bank queue. Stage C holds the
  lanes not yet admitted and the side lanes of the beat being admitted, and
  the kept and side lanes of the beat waiting in the other payload slot.
  The set of a stage follows from the set bit and the markers ahead of it,
  and the waiting beat counts as one stage behind the beat being admitted.

Besides the total balance, the harness keeps one balance per stage, moved by
the transfers between stages (skid to B, B to either stage C slot, C to the
queues and to the side output, queue to bank output). A waiting beat that
moves into the admission slot stays within the stage C balance. Each stage
balance must equal what that stage holds, and the stage balances must add up
to the total. The harness
also counts markers accepted at the input, pushed at stage C and popped by
each bank.

Properties
~~~~~~~~~~

==========================  ================================================  =============
Property                    Meaning                                           Tasks
==========================  ================================================  =============
``assert_conserved``        every cycle, the watched balance (entered minus   account,
                            left) equals what the unit holds                  total
``assert_skid_account``     the skid buffer balance equals what it holds      skid, total
``assert_b_account``        the same for stage B                              b, total
``assert_c_account``        the same for stage C                              c, total
``assert_side_account``     the same for the side output register             side, total
``assert_ledger``           the stage balances add up to the total            ledger, total
``assert_queue_account``    per bank, the queue balance equals the queued     queues, total
                            weights
``assert_markers_aligned``  per bank, markers popped plus markers in the      all but
                            queue equal the markers pushed at stage C, so a   account
                            marker enters every queue in the same cycle
``assert_set_order``        an entry or marker at a bank output carries the   all but
                            set of the job after the markers that bank has    account
                            popped, and a side update the set of the job
                            after the markers pushed
``assert_jobs_in_flight``   the markers in the skid buffer, stage B and both  all but
                            stage C slots account for every marker accepted   account
                            but not yet pushed
``assert_stages``,          supporting invariants: stage contents (markers    every task
``assert_queues``           carry no lanes, one side class per lane and one
                            lane per class in both stage C slots, no waiting
                            beat without a beat being admitted), queue
                            pointers, and set bits in every queue that
                            change only after a marker
==========================  ================================================  =============

The account task checks every property above except the order group, which
is proved on its own, and the total task checks all of them. The stage holdings add up to what the unit holds, so
once every stage account and the ledger hold, ``assert_conserved`` follows.
Because the watched account is any bin or side bin of either set, the
accounts are per bin, and the total over all bins follows from them.

Together, ``assert_set_order`` and the accounts mean that no entry of a job
leaves a bank after that bank's marker of the job, unless it is held back by
two whole jobs of the same set. That case is not excluded here.

Input rules
~~~~~~~~~~~

* Reset is asserted in the first cycle and may return in any later cycle.
* A lane carries at most one side bit. ``acc_valid`` and the payload may
  change while not accepted, and ``bank_ready`` is free in every cycle.
* Weights are free at 3 bits. The balances are 4 bits wide and compared
  modulo 16, so a single lane lost or counted twice (a weight from -8 to 6,
  not 0) always shows.

Results
~~~~~~~

=======  ================  ==============  ===========  =================
Task     Engine            Depth           Run time     Result
=======  ================  ==============  ===========  =================
order    smtbmc bitwuzla   k-induction, 2  about 40 s   pass (unbounded)
skid     smtbmc bitwuzla   k-induction, 2  about 35 s   pass (unbounded)
b        smtbmc bitwuzla   k-induction, 2  about 25 s   pass (unbounded)
c        smtbmc bitwuzla   k-induction, 2  about 40 s   pass (unbounded)
side     smtbmc bitwuzla   k-induction, 2  about 30 s   pass (unbounded)
account  abc bmc3          8               about 45 s   pass (bounded)
total    smtbmc bitwuzla   k-induction, 2  about 55 s   pass (unbounded,
                                                        modulo 4)
ledger   smtbmc bitwuzla   k-induction, 2  over 5 min   undecided
queues   smtbmc bitwuzla   k-induction, 2  over 5 min   undecided
=======  ================  ==============  ===========  =================

Run times are from the ``make formal-csw_conflict.TASK`` targets of commit
``954d9d4``, run with the shared bin tasks four at a time on a machine that
other jobs kept busy. The order properties and the accounts of the skid
buffer, stages B and C and the side output are proved for every reachable
state. On the same machine under a heavier load, the order to side tasks
took three to four and a half minutes with yices (c came within 30 s of the
time-out), and about a minute with bitwuzla.

The total task proves every property of the harness in one task (order
group, supporting invariants, every stage account, the ledger, the queue
accounts and ``assert_conserved``) with 2-bit balances. Conservation of every
bin and side bin of either set, through merge, queues and replay, therefore
holds for every reachable state modulo 4. A lane lost or counted twice
shows in it unless its merged weight is -8, -4 or 4.

With 4-bit balances the ledger and the queue accounts are still not proved
unbounded, so the total balance modulo 16 is proved only to depth 8. With
yices the ledger and queues tasks had not finished after five minutes with
the order group in the task, or after ten with it assumed. Bitwuzla timed out
on both at 15 minutes with the order group in the task, and had not finished
after ten with it assumed. With bitwuzla outside ``make``, the ledger closes
with 1-, 2- and 3-bit balances in about 75, 55 and 220 s, and the queue
accounts in about 90, 90 and 330 s. What the solvers cannot do in time is
the 4-bit arithmetic of the sums. The total task closes with 3-bit balances
in about 9.5 minutes, past the time-out, and timed out at 15 minutes with
4-bit balances. The 4-bit ledger and queues tasks run with
``make formal-extra`` and fail by time-out.

``acc_ready`` rises two cycles after reset and a beat without conflict
reaches a bank output four cycles after it is accepted, so depth 8 covers
one or two beats from input to bank output and never fills a queue. The last
step alone took 30 to 65 s at these widths. With bitwuzla the account task
reached depth 8 in about 40 s and depth 9 in about four and a half minutes,
too close to the time-out to keep.

What is left out
~~~~~~~~~~~~~~~~

* The total balance is proved unbounded only modulo 4, and modulo 16 to
  depth 8. A full queue is reached only in simulation.
* The proofs use 3-bit update weights. The full widths run only in the
  simulation below.
* With two lanes a merge group has at most two operands, which go straight to
  the carry-propagate add, so the 3:2 compressors of ``csw_conflict_tree.v``
  are not in any proof. A deliberate fault in the compressor carry passed
  the total task, while the merge unit test of the large build finds it.
* Read-error bits and the progress of stage C are not checked.

Shared bin unit
---------------

The harness (``formal/csw_bins_formal.sv``) instantiates csw_bins with two
lanes, two banks, eight shared bins and a 64-bit data bus. The proofs set
``PRIV_WIDTH`` to 2 and ``BIN_WIDTH`` to 6, for these reasons:

* Bins are 6 bits wide, so the clamp limits are -32 and 31. Weights are 4
  bits wide (-8 to 7), which is ``MERGE_WIDTH`` with two lanes.
* Five updates of one bin in consecutive cycles reach a limit from 0. Five
  is also the number of cycles in which a bin's value is forwarded (add,
  write and last-write registers), so a clamped sum is forwarded to the next
  update within the proof.
* The carry-select add splits the 7-bit sum into parts of 2, 2 and 3 bits,
  and the 4-bit weight fills the low and middle parts, as the 32-bit weight
  fills the two 16-bit parts in the large build.
* Each RAM holds four 6-bit words and takes the flop path of the RAM
  wrapper.

Reference and chains
~~~~~~~~~~~~~~~~~~~~

The harness keeps a reference value per set and bin and per side bin. Every
entry taken on ``bank_*`` and every side update adds its weight with the
clamp of the specification (a sum outside the bin range takes the nearer
limit), and a read returns the value and clears it. A reference flag per set
is set by any update of the set that clamps and cleared by its release.

Each update in a bank pipeline carries the reference value of its bin before
and after it. For every bin, the chain starts from the stored word (0 if a
readout clear of the bin is in flight) and runs through the updates in
flight from the oldest. Each must start from the value that the one before
it left, and the youngest must leave the reference value. This is the
per-bin account that makes the proof inductive, and it holds for updates to
one bin at every spacing, back to back included.

Properties
~~~~~~~~~~

==============================  ==================================================
Property                        Meaning
==============================  ==================================================
``assert_read_value``           a read returns the clamped sum of the set's
                                updates to the bin since it was last read (0
                                after init), so the bin is cleared by the read
``assert_read_valid``           ``rd_data_valid`` follows ``rd_valid`` by exactly
                                three cycles
``assert_chains``               every cycle after init, the chain of every bin
                                and side bin holds as above
``assert_operands``             an update in flight leaves the clamped sum of the
                                value before it and its weight, the add stage
                                starts from the value before it (from the RAM or
                                any forwarding path), and the write stage writes
                                that sum and flags a clamp exactly when the
                                reference clamps
``assert_overflow_reported``    once a set is drained, its overflow flag equals
                                the reference flag
``assert_overflow_sticky``      an overflow flag stays set until its set is
                                released or the unit is reset
``assert_flags``                every cycle, the reference flag equals the
                                unit's flag or a clamp still in flight
``assert_drained``              ``set_drained`` is high only after every bank has
                                taken the set's marker
``assert_readout``,             supporting invariants: the word of a read in
``assert_readout_pipe``,        flight equals the expected value at the RAM and
``assert_readout_valid``,       at the read register, the readout delay matches
``assert_order``,               the expected reads, a bank holds an update or
``assert_init``                 marker of a set only while the set is open or
                                behind its marker and never during its readout,
                                and until init is done nothing has entered and
                                the words below the init address are clear
==============================  ==================================================

All of them are proved in one task. The harness can also prove them in four
groups with the earlier groups assumed (``CHECK`` and ``ASSUME``), which we
used while writing the invariants.

The cover task reaches updates to one bin 1, 2, 3, 4 and 5 cycles apart (the
last one meets the RAM and no forwarding path), a read of a bin that holds
updates, a read of a clamped bin of a flagged set, a read of a bin of one
set while an update to the same bin of the other set is in the pipeline, and
an update at each of the four addresses of each bank
(``cover_update_addr``).

Readout and accumulation meet only in that last way. A set is read only once
it is drained, and it takes no entry until it is released, so an update
arriving around a readout belongs to the other set and is counted there
exactly once (``assert_chains``).

Input rules
~~~~~~~~~~~

* Reset is asserted in the first cycle and may return in any later cycle.
* Weights are free.
* A bank takes no entry or marker of a set after its marker of that set,
  until the set is released. A side update comes only after ``init_done``
  and before any bank has taken its set's marker.
* A read or a release addresses a set with ``set_drained`` high, and a read
  of the side bins addresses bin 0 or 1.
* Entries may arrive in any cycle on any bank.

Results
~~~~~~~

=======  ================  ==============  ===========  ==================
Task     Engine            Depth           Run time     Result
=======  ================  ==============  ===========  ==================
prove    smtbmc bitwuzla   k-induction, 4  about 19 s   pass (unbounded)
reach    smtbmc yices      28              about 31 s   all covers reached
=======  ================  ==============  ===========  ==================

Run times are from ``make formal`` on commit ``193fcf2``, six tasks at a
time on a machine that other jobs kept busy. The covers are reached at
steps 6 (an update at each address), 7 to 11 (the five spacings), 13 (a read
beside an update of the other set), 15 (a read of a bin with updates) and 18
(a read of a clamped bin).

The harness had once used the same integer loop variables (``ref_set``,
``ref_account``) in the combinational block of the reference and in the
clocked block that stores it. Yosys then made ``ref_account`` a flop whose
output also drove the address of bank 1, and its check reported conflicting
drivers on ``bank_addr[3:2]``. In the model that bank's address was tied to
1 (bin 3). A cover of an update of bank 1 at any other address, added to a
copy of that harness, was unreachable to depth 12. The proofs passed in that
state, so until commit ``17c2239`` they checked bank 1 at one address only.
A deliberate fault in a copy of ``csw_bins.v``, which sends the updates of
bank 1 at address 2 to address 0, passed the prove task of the old harness
and fails that of the new one on ``assert_chains``.
Each block now has loop variables of its own, the Yosys check reports no
problem, and ``make formal`` fails a task whose check reports one. With the
address free the prove task still passes by induction at depth 4, and the
reach task finds an update at every address of both banks in step 6.

With yices the induction step of the whole task did not finish within five
minutes, while bitwuzla proves it in seconds. Two deliberate faults in a
copy of ``csw_bins_bank.v`` (no last-write forwarding, and no clamp) each
made the prove task fail on ``assert_operands`` within a few seconds.

What is left out
~~~~~~~~~~~~~~~~

* The proof covers a one-word read bus. The group select of wider buses and
  the 48-bit datapath run only in simulation, in the unit tests and the wide
  harness below.
* Read-error flags are not checked.

Joint bin path
--------------

The joint harness (``formal/csw_joint_formal.sv``) connects csw_private,
csw_conflict and csw_bins as the top level does, at two lanes, eight private
bins, eight shared bins, two banks and a 64-bit data bus. The private values
are 4 bits wide, one bit wider than in the private bin harness, and the bin
width is that of the shared bin harness, so a private bin crosses its
threshold after a few updates and a shared bin clamps after a few beats:

=========================  =====  ========
Parameter                  Value  Default
=========================  =====  ========
``PRIV_WIDTH``             4      24
``PRIV_THRESHOLD_LOG2``    2      22
``WEIGHT_WIDTH``           3      17
``BIN_WIDTH``              6      48
=========================  =====  ========

The harness takes the place of csw_regs and csw_out. It dispatches jobs into
sets 0, 1, 0, 1, each only into a set that has been released. Once the oldest
busy set has drained, it reads every bin and both side bins of the set, one a
cycle, and releases the set in the next cycle. It keeps a reference sum per
set for every bin and side bin. Each valid lane of a data beat accepted on
``upd_*`` adds its weight to the sum of its bin in the set of its job, and the
release clears the set's sums.

Properties
~~~~~~~~~~

The set's bins are compared in the cycle in which ``set_drained`` rises, that
is once every bank has retired the job's marker. The stored values are read
from the bank RAMs and the side bin registers.

=====================  ===================================================  ============
Property               Meaning                                              Tasks
=====================  ===================================================  ============
``assert_sums``        every bin and side bin of the set holds the job's    sums, deep
                       sum for it, clamped to ``BIN_WIDTH``
``assert_overflow``    ``set_overflow`` is set exactly when one of the      sums, deep
                       sums lies outside the bin range
``assert_read_error``  ``set_read_error`` equals the read-error bit of      sums, deep
                       the job's marker
``assert_drain_busy``  a set drains only while it holds a dispatched job    sums, deep
=====================  ===================================================  ============

Input rules
~~~~~~~~~~~

* Reset is asserted in the first cycle and may return in any later cycle.
* A job is pushed only after both units have finished their init, and only
  into a free set. The private or direct path is free, and the sweep period
  is 0 to 3.
* Update beats come only for a dispatched job whose marker has not been sent,
  and hold their payload until accepted. A marker carries no lanes, and a
  lane has at most one side bit.
* Every weight of a job has the sign picked for the job at dispatch. Each add
  in a bank or side bin is clamped on its own, so the clamped total is the
  exact expected value only when no weight of the job undoes a clamp. Jobs of
  either sign follow each other in the two sets.

Results
~~~~~~~

=======  ================  =====  ===========  =========================
Task     Engine            Depth  Run time     Result
=======  ================  =====  ===========  =========================
sums     smtbmc bitwuzla   25     about 2 min  pass (bounded)
deep     smtbmc bitwuzla   29     over 5 min   undecided at step 26
reach    smtbmc yices      30     about 2 min  reached
=======  ================  =====  ===========  =========================

Both inits take the first five cycles, and a job's marker reaches
``set_drained`` about 16 cycles after its first update beat. The reach task
shows an end flush and a sweep flush at step 9, a threshold flush at step 12,
the first drain (an empty job) at step 23, and at step 24 the drain of a job
with weights, the drain of a private job and the drain of set 1. The first
drain with a clamped bin comes at step 28. Depth 25 therefore checks only the
drains at steps 23 and 24, of jobs whose few update beats and marker follow
the init at once, on either path and with sweeps, but no clamp. The deep
task, which would include the clamp, runs with ``make formal-extra`` and
fails by time-out.

We tried three ways to go deeper. With abc bmc3, step 24 did not finish
within five minutes, whether every bin was compared, one freely watched bin,
or direct jobs only. smtbmc with bitwuzla finished step 24 in about 70 s and
step 25 in about three minutes, on a loaded machine, so the target keeps
depth 25.

What is left out
~~~~~~~~~~~~~~~~

* No clamp and no second job in a set within the proof. Both run in the
  simulation below, which checks every drain of a 50,000-cycle run.
* Jobs whose weights have both signs are not checked against a clamped total,
  because the result then depends on the order of the adds.

Fetch order after a read error
------------------------------

The fetch harness (``formal/csw_fetch_formal.sv``) runs csw_fetch at two
lanes and a 64-bit data bus against a memory model. Each job reads from its
own 1 KiB region, whose number is the job's place in the dispatch order modulo
8, so address bits 12:10 of a burst give its job. The memory answers bursts in
issue order, with free gaps between beats and a free OKAY or SLVERR response
per beat, and holds a beat with its response until it is taken. Every byte of
a beat carries the burst's job in bits 2:0 and the error bit in bit 3. The
memory queues up to four bursts and holds ``arready`` low while it is full.

Properties
~~~~~~~~~~

================================  ==================================================  ======
Property                          Meaning                                             Task
================================  ==================================================  ======
``assert_beat_job``               a beat taken, kept or dropped, belongs to the job   walk
                                  of the data walker
``assert_job_closed``             while the data walker is idle, no beat of its last  walk
                                  job is left in memory
``assert_issue_after_error``      a burst loaded after the cycle of an error beat     issue
                                  waits until the failed job's beats have all
                                  arrived, and a failed job loads no further burst
``assert_group_job``              every valid lane of a group holds a pixel of the    groups
                                  job whose marker comes next, from a beat without
                                  an error
``assert_marker_error``           the marker flags a read error exactly when its job  groups
                                  took an error beat
``assert_issue_strict``           no burst is shown after an error beat while the     strict
                                  failed job has beats to come, unless it was shown
                                  before (the rule of the interface)
================================  ==================================================  ======

Input rules
~~~~~~~~~~~

* Reset is asserted in the first cycle and may return in any later cycle.
* A job is pushed only while ``job_ready`` is high. A job that is not empty
  has 1 to 15 pixels a row, 1 to 3 rows, a base 0 to 63 bytes into its region
  and a stride of 0 to 127 bytes, in any format.
* ``arready``, the gaps between beats, every response and ``grp_ready`` are
  free.

Results
~~~~~~~

=======  ================  =====  ===========  ===========================
Task     Engine            Depth  Run time     Result
=======  ================  =====  ===========  ===========================
walk     smtbmc bitwuzla   16     about 95 s   pass (bounded)
issue    smtbmc bitwuzla   16     about 45 s   pass (bounded)
groups   smtbmc bitwuzla   16     about 45 s   pass (bounded)
strict   smtbmc bitwuzla   16     about 18 s   pass (bounded)
reach    smtbmc yices      22     about 6 s    reached
=======  ================  =====  ===========  ===========================

The reach task shows a drain by walk and a drain by count at step 8, a marker
with a read error at step 9, and the next job's first beat taken after a
drain by walk at step 11 and after a drain by count at step 15. Depth 16
covers all of them. No property is proved unbounded. With abc bmc3 the walk
task reached only depth 15 within five minutes, and abc pdr on all the
properties had reached frame 10 after four minutes. An unbounded proof needs
an invariant tying the address walker's remaining beats to the data walker's
count, which was not written.

A planted bug in a copy of ``rtl/csw_fetch.v``, a drain by count that ends at
once, made the walk task fail at step 9 and the simulation below fail on
every property but the strict one.

The strict task first failed at step 7. The unit loaded a burst in the cycle
in which it took an error beat, because its hold on new bursts starts a cycle
later, and that burst was shown on the address channel one cycle after the
error while the failed job still had beats to come. In the counterexample a
single job (12-bit pixels, 5 pixels by 3 rows, base offset 7, so two beats a
row) took SLVERR on its first beat, and the address walker loaded the burst
of row 1 in that cycle. No beat went to the wrong job, but the interface
allows no further read of the failed job. The error beat now also blocks a
load in its own cycle, and the strict task passes to depth 16.

Simulation of the harnesses
---------------------------

Each harness also runs in the simulator on random legal inputs for 20,000
cycles, with the same properties (``make formal-sim``, and the tests
``formal-sim-private``, ``formal-sim-conflict``, ``formal-sim-bins``,
``formal-sim-joint`` and ``formal-sim-fetch`` in ``make test``). A
property that fails is counted in the harness, and the testbench reports FAIL
when the count is not zero.

* ``formal/csw_private_sim_tb.sv`` drives ten private harnesses, one per
  watched bin, with every property switched on, weights from -2 to 1, random
  resets, job pushes, markers and ``acc_ready`` from 10% to 100%. It requires
  markers to have left, a threshold crossing during a sweep pass and a sweep
  race closed by the end flush. On seed 21 (``make test-formal-sim-private``
  on commit ``746bef6``) it saw 692 markers, 88 threshold flushes, 29
  crossings during a sweep pass, 28 sweep races and 16 of them closed by the
  end flush, and the longest marker wait with ``acc_ready``
  high was 11 cycles. In a copy of the lane with the threshold flush value
  dropped, ``assert_lane_accounts`` failed, and with the stage 5 flush left
  out of the forwarding ``assert_reads`` failed in simulation, and the lanes
  and pipeline tasks no longer passed.
* ``formal/csw_conflict_sim_tb.sv`` drives twenty conflict harnesses, one per
  set and account, on the same inputs, with weights from -3 to 3, full-scale
  weights, pairs that cancel and ``bank_ready`` from 10% to 100%. Twenty more
  at the narrow widths of the proofs take random 3-bit weights on the same
  beats.
* ``formal/csw_bins_sim_tb.sv`` runs jobs in alternate sets with markers at
  random times per bank, reads every bin and side bin of each drained set
  (sometimes a bin twice) while the other set accumulates, then releases it,
  with a reset half way. It drives the narrow harness of the proofs, where a
  job leans up, down or neither so that bins reach both limits, and a second
  harness with 48-bit bins and full-scale 26-bit weights on the same control
  inputs. The test fails unless more than ten reads return a clamped bin
  (247 in the run with seed 21, ``make test-formal-sim-bins`` on commit
  ``746bef6``).
* ``formal/csw_joint_sim_tb.sv`` runs 50,000 cycles of jobs of 0 to 60 beats
  on either path, with weights of one sign per job, bins drawn from a range
  that changes every 1,000 cycles so that some bins clamp, and a reset half
  way. Its reference sums are 16 bits wide. It requires at least 200 drains,
  20 of them with a clamp and 20 without, 50 of private jobs and 100
  threshold flushes.
* ``formal/csw_fetch_sim_tb.sv`` runs 100,000 cycles with a memory queue of
  eight bursts, read errors on up to 6% of beats, and ``arready``, ``rvalid``
  and ``grp_ready`` from 10% to 100%, with a reset half way. It requires at
  least 2,000 markers, 100 of them with a read error, and 500 beats dropped by
  walk and 10 by count.

All five pass. The first simulation run found that ``assert_marker_order`` in
the private harness compared a 5-bit difference at 32 bits, so it failed once
the marker counters wrapped. The difference is now taken at 5 bits. Removing
the side output register from the conflict account made ``assert_conserved``
fail within the first thousand cycles, leaving the waiting stage C beat out
of the stage C holding made ``assert_c_account`` and ``assert_conserved``
fail within the first 50 cycles, and a reference that is not cleared
by a read made ``assert_read_value`` fail, so both checks are seen to bite in
simulation.

On seed 21 (``make test-formal-sim-joint`` and ``test-formal-sim-fetch`` on
commit ``746bef6``) the joint test checked 664 drains, 124 of them with a
clamped bin and 446 of private jobs, and saw 1,054 threshold flushes. A
reference without the clamp made ``assert_sums`` fail on every clamped
drain. The fetch test took 5,317 markers, 713 of them with a read error, and
dropped 2,237 beats by walk and 48 by count. Before the fix above it counted
61 failures of the strict rule. The planted fetch bug made it fail within the
first 10,000 cycles.

Coswig-CCL
----------

Label unit
~~~~~~~~~~

Harness
^^^^^^^

The harness (``formal/csw_ccl_labels_formal.sv``) instantiates
csw_ccl_labels with its pool at ``LABELS`` 8 and ``MAX_WIDTH`` 8. At this
size every array of the unit is a flop array of ``csw_ram_1r1w``, and the
harness reads the parent table, the label RAM, the prefetch queue and both
merge log banks by hierarchical name. Every input that the walk drives is
free under the rules below, and reset may return in any cycle after the
first. The last-run index ports are free and nothing is checked on them.

The harness keeps a shadow of what the walk knows, moved only by requests at
the ports and by the release pushes of the unit:

=====================  ==========================================================
Shadow                 Content
=====================  ==========================================================
``live_reg``           labels taken and neither freed by the walk nor handed to the
                       release at a row end
``releasing_reg``      losers of the row before the last row end, not yet pushed
                       back into the pool
``lost_cur_reg``       losers logged in the row being walked
``lost_prev_reg``      losers logged in the row before, which the last row end
                       replayed
``taken_cur_reg``      labels taken in the row being walked
``cur_log_reg``        merge log of the row being walked, in order
``prev_log_reg``       merge log replayed at the last row end
``release_log_reg``    losers being released at the last row end
``ref_parent_reg``     reference parent table
``parity_reg``         parity of the row being walked
=====================  ==========================================================

The reference parent table is the sequential replay of the merge logs. A take
sets the parent of its label to the label. From the cycle after a row end is
taken, the reference applies the row's log from its last entry down, one
entry a cycle, each as ``parent[loser] := parent[winner]``. The unit reads
its log at the same rate, so the reference is done before the unit's row
end, and every check of a written parent compares with the finished
sequential result of that loser.

Properties
^^^^^^^^^^

==========================  ===================================================  =======
Property                    Meaning                                              Task
==========================  ===================================================  =======
``assert_logs``             both merge log banks hold the shadow logs of this    logs
                            row and the row before, and during a row end the
                            bank being released still holds its losers
``assert_losers``           each loser of either log is live and logged once,    logs
                            a winner is live and has not lost in the row before
                            or in an earlier entry of its row, and the losers
                            still to release are distinct
``assert_fill_quiet``       during a fill no label is live, releasing or         logs
                            logged
``assert_take_free``        no label is taken while live or releasing            pool
``assert_owned_once``       outside a fill every label is exactly once live,     pool
                            releasing or in the pool (head, prefetch queue,
                            reads in flight and the stored part of the RAM)
``assert_fill_order``       during a fill the pool holds the labels pushed so    pool
                            far, each once
``assert_full_after_fill``  in the cycle after a fill, after reset or a          pool
                            rebuild, the pool holds every label once
``assert_full_at_rest``     with the tables ready and no label live or           pool
                            releasing (between jobs), the pool holds every
                            label once
``assert_pool_shape``       pointers agree with the counts, stale prefetch       pool
                            entries exist only in the first cycles of a fill,
                            reads in flight never overbook the prefetch queue,
                            and the live count and ``alloc_exhausted`` agree
                            with the shadow
``assert_release``          the release reads its bank back to back, and the     pool
                            losers still to push are exactly the releasing
                            ones
``assert_release_pending``  every pushed loser is releasing                      pool
``assert_replay_shape``     the replay reads its log from the last entry down,   replay
                            each pipeline stage holds the entry next in line,
                            the reference runs at the same pace, and a take
                            write lands before the first replay read
``assert_roots``            in the reference a label that has not lost is its    roots
                            own parent, and an applied loser has its winner's
                            parent, which is a root
``assert_take_write``       a pending take write is for a live label taken in    roots
                            this row that has not lost
``assert_own_parent``       a live label that has not lost in the replayed row   own
                            is its own parent in the parent table from the
                            cycle after its take
``assert_no_early_read``    no parent read, by the walk or the replay, names a   own
                            label in the cycle its take write lands
``assert_replay_write``     every replay write carries the reference parent of   parents
                            its loser, the check of C1 in the design review
``assert_replayed``         a loser of the replayed row holds its reference      parents
                            parent once its write has landed and itself before,
                            so every loser holds it when the row end is over
``assert_replay_values``    the parent read of each entry in flight returned     parents
                            what the table held at the read, and the
                            forwarding registers hold the reference parents
                            of their losers
``assert_lookups``          a lookup returns the reference parent of its label   parents
                            two cycles later
==========================  ===================================================  =======

Together, ``assert_take_free`` and ``assert_owned_once`` mean that a label is
never handed out while live and never lost or duplicated while it travels
through the release and the pool. ``assert_own_parent`` and
``assert_no_early_read`` mean that a label taken by a fresh run is its own
parent before any read can reach it. ``assert_replayed`` gives the replay
result of C1 for every row end.

Each task proves its group with the groups before it assumed, in the order
logs, pool and replay, roots, own, parents. The order has no cycle, so the
six tasks together prove every property. The pool task assumes the logs
group, the replay task the logs group, the roots task logs, pool and replay,
and so on down the list.

Input rules
^^^^^^^^^^^

These are the rules of the walk, stated on the shadow:

* ``alloc_take``, ``free_valid``, ``merge_valid`` and ``parent_rd_en`` come
  only while ``tables_ready`` is high and never with ``rebuild_valid``.
* A take comes only with ``alloc_valid`` high and ``alloc_exhausted`` low.
* A free names a live label that has not lost in this row or the row before
  and has not won a union in this row (a completed root).
* A union names two different live labels, neither of which has lost in this
  row or the row before, and neither of which is freed in the same cycle. Its
  parity is that of the row being walked.
* A lookup names a live label taken before this row.
* A row end never comes with a rebuild. It carries the parity of the row
  being walked, unless both logs are empty, and the parity of the next row is
  the other one.

Results
^^^^^^^

=======  ===============  ===============  ============  ===================
Task     Engine           Depth            Run time      Result
=======  ===============  ===============  ============  ===================
logs     smtbmc bitwuzla  k-induction, 2   34 s          pass (unbounded)
pool     smtbmc bitwuzla  k-induction, 2   86 s          pass (unbounded)
replay   smtbmc bitwuzla  k-induction, 2   19 s          pass (unbounded)
roots    smtbmc bitwuzla  k-induction, 2   100 s         pass (unbounded)
own      smtbmc bitwuzla  k-induction, 2   29 s          pass (unbounded)
parents  smtbmc bitwuzla  k-induction, 2   62 s          pass (unbounded)
reach    smtbmc yices     24               30 s          all seven reached
=======  ===============  ===============  ============  ===================

The run times are those of ``make formal`` on commit ``31c7bb3``, three
tasks at a time (``JOBS=3``) on eight cores with a load average of about 42
from other jobs. All 32 tasks of the target passed, the 25 of Coswig-HIST
among them, in 12 minutes 12 seconds. Every property of the label unit holds
for every state reachable from reset under the rules above, at these sizes,
so no depth limits them. The seven tasks alone, rerun on commit ``ac69bc0``
(whose harness differs from ``31c7bb3`` in one comment), passed again in
2 minutes 29 seconds, three at a time.

We first proved all groups in one task, with the reference applying a whole
log in the row end cycle. That task passed in 578 s, too close to the
time-out, and the parent group alone had not finished after six minutes.
Applying the reference one entry a cycle and splitting the groups brought
every task under two minutes.

In a copy of the unit with the forwarding of the entry one ahead removed,
the parents task no longer passed (its induction step fails on
``assert_replay_write``), and the simulation below failed on the same
property. A bounded run of the parents group alone, to depth 20 and with no
group assumed, found the case of C1 in 48 s: labels 0 to 3 are taken, the
unions 1->0 and 0->2 are logged, the second in the cycle of the row end, and
in step 19 the replay writes parent 0 for label 1, where the sequential
replay gives 2. In a copy of the pool whose head takes stale prefetch entries after
a rebuild, the pool task no longer passed (``assert_fill_order`` and
``assert_pool_shape``). Neither copy is in the repository.

Reached states
^^^^^^^^^^^^^^

==============================  ================================================  ====
Cover                           State                                             Step
==============================  ================================================  ====
``cover_rebuild_live``          a rebuild taken while labels are live             11
``cover_chain_row_end``         a row end whose log holds two or more entries     14
                                whose winner loses later in the row
``cover_exhausted``             every label live                                  18
``cover_refill_after_rebuild``  the fill after a rebuild ends with every label    19
                                in the pool
``cover_forward1``              a replay write that takes its parent from the     19
                                entry one ahead (C1)
``cover_forward2``              a replay write that takes its parent from the     21
                                entry two ahead
``cover_release_to_rest``       losers released, and every label back in the      22
                                pool with none live
==============================  ================================================  ====

What is left out
^^^^^^^^^^^^^^^^

* Only ``LABELS`` 8 is proved. The shipped build maps the arrays onto
  register-file macros, whose models are not in the proof.
* The walk is not in the harness. Its rules above are assumed, and a walk
  that breaks one (a lookup of a label taken in the same row, or a request
  in the cycle of a rebuild) is outside the proof.
* The last-run index table and the order in which the pool hands out labels
  are not checked. The pool is checked as a set, each label once.
* Timing is not proved: the length of a fill or a row end, and the cycles
  before a freed label is offered again.
* Properties are not checked in reset cycles. A reset may come in any cycle,
  and the properties hold from the cycle after it.

Simulation
^^^^^^^^^^

``formal/csw_ccl_labels_sim_tb.sv`` (``make test-formal-sim-ccl-labels``,
part of ``make test`` and ``make formal-sim``) runs the harness for 200,000
cycles on random legal requests, chosen from the harness's own shadow so
that they keep the rules above. Rates change every 2,000 cycles, drains free
every root and end rows until the pool is at rest, and a reset comes half
way. Besides the properties of the proof it runs their concurrent forms
(``sva_*``) written as implications over cycles. It requires 5,000 row ends,
200 of them with a chain, 200 writes forwarded from one entry ahead and 100
from two ahead, 50 rebuilds with live labels, 200 rests and 100 cycles with
every label live. On seed 21 (commit ``31c7bb3``) it saw 27,191 row ends,
1,328 with a chain, 4,060 and 984 forwarded writes, 13,621 released losers,
20,237 lookups, 895 rebuilds (668 with live labels), 16,505 rests and
19,907 cycles with every label live, with no property failing.

Walk, labels and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness (``formal/csw_ccl_uf_formal.sv``) wires csw_ccl_walk,
csw_ccl_labels and csw_ccl_stats together as the block does, at
``MAX_WIDTH`` 8 and ``LABELS`` 8. Every RAM of the three units is then held in
flops. Coordinates, run sums and record fields keep the widths of the block,
because they come from the shared defines. The job push, the run stream and
``rec_ready`` are free under the input rules below, and the harness keeps
three running totals of the open job: the area, sum of x and sum of values of
the runs the walk has taken, less those of the records the statistics unit
has emitted. They are cleared when the job's marker leaves the statistics
unit. A second ledger follows the walk alone: the sums of the runs its steps
take, less the chain deltas it commits to the statistics unit, must equal its
chain accumulator in every cycle, so a lost or doubled run shows in the row
where it happens.

The harness also counts the runs and unions of the current row and of the
two rows before it, which give the bounds below. The row bound is the
specification's per-row cycle bound of the walk, with ``L`` =
``CSW_CCL_REFILL_LATENCY`` = 16:

* A row ``y`` takes at most ``R(y) + R(y-1) + max(M(y-1), M(y-2)) + L``
  cycles, counted as the specification counts them, from the cycle after the
  walk took the ``ROW_END`` of row ``y - 1`` (for row 0, from the first
  cycle the stream is offered) to the cycle it takes the ``ROW_END`` of row
  ``y``.
* In a row walk or the wait before the job's marker, the walk goes at most
  ``max(M(y-1), M(y-2)) + L`` cycles without a step, a row end or the
  marker.
* After the label unit takes a row end, its tables are busy for at most
  ``max(M(y), M(y-1)) + 4`` cycles. The two log walks read one entry a cycle
  each, and the last entry still needs the two-cycle log read and the parent
  write before the unit returns to idle.

Properties
^^^^^^^^^^

==========================  ==================================================  ====================
Property                    Meaning                                             Tasks
==========================  ==================================================  ====================
``assert_area``             when the marker of a job without read error or      sums, progress, deep
                            label overflow leaves, the records of the job
                            carried exactly the area of its runs
``assert_sum_x``            the same for the sum of x                           sums, progress, deep
``assert_sum_value``        the same for the sum of values                      sums, progress, deep
``assert_walk_ledger``      in every cycle of a job not stopped by a read       ledger, deep
                            error or an overflow, the sums of the runs that
                            walk steps have taken, less the chain deltas
                            committed, equal the chain accumulator
``assert_record_in_job``    a record or marker is offered only while a job is   sums, progress, deep
                            open
``assert_marker_last``      the marker leaves only after the walk has taken     sums, progress, deep
                            the job's marker
``assert_marker_error``     the marker's read-error flag is that of the job's   sums, progress, deep
                            run stream marker
``assert_row_end_time``     the end-of-row bound above                          sums, progress, deep
``assert_row_time``         the per-row bound above                             progress
``assert_stall``            the walk stall bound above                          progress
==========================  ==================================================  ====================

The reach task covers a job without error whose marker leaves after a
record (``cover_clean_records``), end-of-row work with at least one union
(``cover_row_end_work``) and a marker with a read error
(``cover_error_marker``). The reachdeep task adds a job without error that
had a union (``cover_clean_union``).

Input rules
^^^^^^^^^^^

* Reset is asserted in the first cycle only.
* A job is pushed only while ``job_ready`` and ``init_done`` are high, and
  only once the marker of the job before has left the statistics unit, so
  the walk holds one job at a time. The connectivity is free.
* Run stream entries come only between the push and the walk's taking of the
  marker, and hold their payload until taken.
* A run has ``start <= end < MAX_WIDTH``, starts at least two columns after
  the end of the run before it in the row, and has ``end - start + 1`` as its
  area. Its sum of x and sum of values are free below 64 and its sum of x^2
  is free, so the proof holds for any partial sums, not only those of the
  columns.
* A ``ROW_END`` may come at any time, so empty rows are included. A marker
  without read error comes only at the start of a row, after at least one
  row. A marker with read error may come anywhere, also inside a row.
* In the progress and reach tasks only, ``rec_ready`` is high in every cycle
  and the stream offers an entry in every cycle until the walk takes the
  marker.

Results
^^^^^^^

=========  ================  =====  ============  ===================================
Task       Engine            Depth  Run time      Result
=========  ================  =====  ============  ===================================
sums       smtbmc bitwuzla   42     272 s         pass (bounded)
ledger     smtbmc bitwuzla   38     221 s         pass (bounded)
progress   smtbmc bitwuzla   40     259 s         pass (bounded)
reach      smtbmc yices      42     184 s         reached, the record job at step 41
deep       smtbmc bitwuzla   60     over 600 s    undecided at step 41
reachdeep  smtbmc yices      60     over 600 s    undecided at step 52
=========  ================  =====  ============  ===================================

The run times of sums, ledger and progress were taken on commit ``669508e``
(``make -j3`` of the tasks' ``formal-`` targets, three at a time), those of
reach, deep and reachdeep on commit ``9a7227c``, with a load average of 35 to
50 on eight cores from other jobs. Run together (``make -j4`` of the four
tasks of the target on commit ``dee1c37``, load average 55 to 60), they
passed in 335 s (sums), 269 s (ledger), 319 s (progress) and 380 s (reach),
so a heavily loaded machine leaves them about four minutes below the
time-out. The cover tasks leave the assertion logic
out and look for their covers only from step 36 (reach) or 50 (reachdeep)
on, to save time. A reach run without that limit found a read-error marker
leaving at step 21 and union work at a row end at step 35. The label pool
fill takes the first nine cycles. At step 41 the reach task finds the marker
of an error-free job whose one run in its one row left as a record. In that
trace the job is pushed at step 9, the walk takes its ``ROW_END`` about ten
cycles after the run is offered and its marker about twelve cycles later,
after the final pass, and the record and marker need four more cycles each
through the statistics unit. Depth 42 therefore checks the sums of one-row
jobs, with and without runs and in either connectivity, and the flags of
jobs cut by a read error. The row bound is checked on rows 0 and 1 and the
stall bound on every cycle to step 39. A job with a union ends its marker at
about step 58, so conservation across a union, a gather and a forwarded
read-modify-write is checked at the marker only by the simulation below. The
deep task, which would check it, and the reachdeep task, which would show
such a job, run with ``make formal-extra`` and fail by time-out. Within depth 38 the ledger task follows the walk through unions and
chains of several runs in rows 0 and 1, but it does not see the gathers and
forwarding in the statistics unit.

We tried two ways to go further. abc pdr on the progress task, for an
unbounded proof, reached frame 21 within the 600-second time-out without
proving a property. For deeper bounded runs, bit-blasting the flops so that
unused record bits drop out of the model did not make the steps faster, and
neither did yices or abc bmc3 in place of bitwuzla. Each step past 35 takes
10 to 60 seconds on the loaded machine, so the target keeps depth 42 for the
sums, 40 for the progress task and 38 for the ledger. With the ledger in the
sums and progress tasks, each took more than seven minutes, so the ledger has
a task of its own. No inductive invariant tying the totals to the live
records was written.

What is left out
^^^^^^^^^^^^^^^^

* Jobs of more than one row end beyond depth 42, so conservation through a
  union is not proved within ``make formal``.
* Sum of x^2, the y sums and the bounding box are not checked, and the label
  overflow is not reached at this size. The record contents of overflow and
  read-error jobs are not checked, only their marker flags.
* Reset returns in no later cycle, and back-to-back jobs in the walk are
  left out by the one-job rule.
* The final pass after the last row has no bound of its own, as in the
  specification. Only the stall bound covers it.

Simulation
^^^^^^^^^^

``formal/csw_ccl_uf_sim_tb.sv`` runs two copies of the harness for 100,000
cycles with a reset of three cycles half way (``make
test-formal-sim-ccl-uf``, in ``make test``). The first takes random jobs of
one to six rows with random density, widths up to ``MAX_WIDTH``, values 0 to
7 a pixel, read errors on up to 10% of the jobs, stream gaps and
``rec_ready`` from 10% to 100%. The second follows the progress rules. Every
harness property runs, the input rules are checked as assertions, and the
testbench adds the same properties as concurrent SVA with implications, the
end-of-row and stall bounds also with fixed windows (``LABELS + 4`` and
``LABELS + 16`` cycles). The test fails on any failed property and unless
each harness ends at least 500 error-free jobs with records and sees 100
unions, and the first at least 50 read errors.

On seed 21 (``make test-formal-sim-ccl-uf`` on commit ``669508e``) the first
harness ended 1,441 error-free jobs, 1,344 of them with records, and 78 jobs
with a read error, and saw 255 unions and 2,738 records. The second ended
1,517 error-free jobs and saw 247 unions. No job overflowed the pool. The
longest end-of-row work took 7 cycles and the longest walk stall 12 cycles.

Three planted bugs, each in a copy of one unit, made the simulation fail: a
chain accumulator that keeps only the last run's sum of values
(``assert_sum_value`` and ``assert_walk_ledger``), a statistics merge that
takes the larger area instead of the sum (``assert_area``), and a label row
end that waits for the replay's write history to drain
(``assert_row_end_time``). With the first, the ledger task fails at step 32,
in row 1 of a job whose row 0 is one run across the width. The second needs
a record merged with another record, which comes only with a union or a
chain over two rows, so no task within ``make formal`` can see it.
