csw_private
===========

csw_private sits between csw_index and csw_conflict. In a private job every
lane adds its weight into its own array of 24-bit bins, and the unit sends
sums on to the shared store only when a bin reaches half range, when a
periodic sweep runs, and at the end of the job. A direct job passes through
beat for beat. The unit is ``rtl/csw_private.v``, with one lane's RAM and
read-modify-write in ``rtl/csw_private_lane.v`` and the word-flush adder tree
in ``rtl/csw_private_tree.v``.

Ports
-----

The streams are the lane updates and accumulate updates of the
microarchitecture notes, and the job context takes ``job_private`` and
``job_sweep_period``.

=====================  ===============================  =====  =====
Port                   Width                            Large  Small
=====================  ===============================  =====  =====
``upd_bin``            ``LANES x BIN_INDEX_WIDTH``      16x12  4x10
``upd_weight``         ``LANES x WEIGHT_WIDTH``         16x17  4x17
``acc_bin``            ``LANES x BIN_INDEX_WIDTH``      16x12  4x10
``acc_weight``         ``LANES x UPDATE_WIDTH``         16x28  4x26
``job_sweep_period``   24                               24     24
=====================  ===============================  =====  =====

* ``job_ready`` is high while the two-entry context FIFO has room. The
  context is popped when the job's marker is issued.
* ``init_done`` rises ``PRIV_BINS/2`` cycles after reset (128 and 32), once
  every word of every lane has been written with 0. No update is accepted
  before that.
* ``acc_valid`` comes from an 8-entry output FIFO. The pipeline never stalls
  after issue, because every op in flight holds a credit in that FIFO. The
  FIFO is split by bits over two ``csw_fifo`` instances in the large build,
  so that no flop array holds more than 4,096 bits.

Parameters
----------

The top levels set only the first three. The widths default to the values of
the specification and are lowered only by the formal harness.

=======================  ===========================  =====  =====
Parameter                Meaning                      Large  Small
=======================  ===========================  =====  =====
``LANES``                lanes per beat               16     4
``SHARED_BINS``          shared bins                  4096   1024
``PRIV_BINS``            private bins per lane        256    64
``PRIV_WIDTH``           private bin width            24     24
``PRIV_THRESHOLD_LOG2``  threshold bit                22     22
``WEIGHT_WIDTH``         lane weight width            17     17
``BIN_INDEX_WIDTH``      derived, log2 SHARED_BINS    12     10
``UPDATE_WIDTH``         derived, PRIV_WIDTH plus     28     26
                         log2 LANES
=======================  ===========================  =====  =====

The threshold test below is exact when ``PRIV_THRESHOLD_LOG2`` is at most
``PRIV_WIDTH - 2`` and ``WEIGHT_WIDTH`` at most ``PRIV_THRESHOLD_LOG2 + 1``.

Storage
-------

Each lane has a ``csw_ram_1r1w`` of ``PRIV_BINS/2`` words of 48 bits, bins
``2w`` and ``2w+1`` in the low and high half of word ``w``. The large build
maps it to one ``fakeregfile_128x64`` per lane, the small build to flops.
A pixel op writes only its own half through the write mask, and a word flush
writes both halves with 0.

The dirty vector has one flop per word, shared by all lanes. A pixel op sets
the bit of every word its private lanes touch, and a word flush clears the
bit of its word. Both take effect at issue, where ops are in order, so a
younger mark can never be lost to an older clear.

Pipeline
--------

One op is issued a cycle and all lanes move in lockstep.

=====  ================================================================
Cycle  Work
=====  ================================================================
0      select the op, read the word in every lane, update the dirty vector
1      RAM read in progress, word compares for forwarding
2      read data, forwarding per half, 24-bit add, threshold test
3      RAM write, first adder-tree stage of a word flush
4      second adder-tree stage
5      beat formed and pushed into the output FIFO
=====  ================================================================

* **Forwarding.** A read issued at cycle t misses the writes of the ops
  issued at t-1, t-2 and t-3, which sit in stages 3, 4 and 5 when the op
  reaches stage 2. Each half is taken from the youngest of those stages that
  wrote it (a flush of the word gives 0), otherwise from the RAM. The word
  compares and this choice are made at stage 1, against the ops then at
  stages 2 to 4, and held in a one-hot select register per half (stage 3,
  4 or 5, RAM, or none for 0). At stage 2 only an AND-OR of registered
  values stands before the add.
* **Threshold.** A new value ``v`` is flushed when ``v >= 2^22`` or
  ``v <= -2^22``, so a stored value lies strictly between -2^22 and 2^22.
  The new value fits in 24 bits because the stored value is below 2^22 in
  magnitude and a weight below 2^16. The test flushes it when bits 23 and 22
  differ, and also when it equals -2^22 (``0xC00000``), where the two bits
  agree. That equality is tested on the two operands of the add, not on the
  sum, so that it adds no delay after the carry chain. The whole value is
  then sent on that lane with the lane's bin, and 0 is written.
* **Word flush.** Both bins of word ``w`` are read in all lanes, each summed
  over the lanes by a two-stage tree of four-input adds (26 then 28 bits in
  the large build), and sent as one beat on lanes 0 and 1 with bins ``2w``
  and ``2w+1``.

Timing
------

The stage 2 add is the longest path of a lane, and it must finish in one
cycle, because an op that follows an op on its own bin at spacing 1 takes
the sum of stage 3 at once. Synthesis of the whole small build built the add
as a chain of full adders. With the word compares and the priority select
still in front of it at stage 2, that path had 70.3 ps of slack
(``make synth`` on commit ``48518f1``). We moved the compares to stage 1
rather than split the add or keep it in carry-save form, which would have
needed a resolved sum for the threshold test and for forwarding in the same
cycle anyway. On commit ``af8a5f3`` the add stage has 275.8 ps of slack in
the whole small build, and the build as a whole 222.8 ps (see the synthesis
notes).

The unit synthesizes alone with its large-build parameters to 41,082 cells
and 16 macros, with 823.0 ps of slack at 384 MHz at the slow corner before
layout (33,251 cells and 858.6 ps in the small build). These figures come
from the unit synthesis of ``make pnr-csw_private.large`` and
``make pnr-csw_private.small`` on commit ``af8a5f3``. The worst paths run
from ``upd_valid`` and ``upd_marker`` through the op select, and no path
into the stage 3 registers of a lane is among the 200 worst.

Moving the compares keeps the lane's behaviour at its ports cycle for
cycle. eqy proved the lane of commit ``af8a5f3`` equal to that of commit
``48518f1`` at 256 and at 64 private bins, by induction to depth 8, with the
register file of the large build compared at its pins. The stage fields,
word compares and forwarded values were left unmatched, so that the new
select registers are checked through the pipeline against the old
compares, and every other register was matched by name. The harness of the
private proofs now takes the stage 5 op fields, which the lane no longer
keeps, from the unit pipeline. Its properties are unchanged. On commit
``af8a5f3`` the nine private tasks and the two joint tasks of ``make formal``
passed, and so did every unit and top-level test of Coswig-HIST but the known
issue of the small spectral completion, and the five private mutant rows were
killed.

Ops
---

==============  ====================================================================
Op              Output beat at cycle 5
==============  ====================================================================
direct          the input beat, weights sign-extended to ``UPDATE_WIDTH``
pixel           side lanes as they came in, plus one lane per threshold flush
word flush      lanes 0 and 1, sums of bins ``2w`` and ``2w+1``
marker          marker with the read-error bit
==============  ====================================================================

Lanes with a zero word-flush sum are dropped, and a beat left with no lane is
not pushed. Side lanes of a private job never touch the arrays.

Sweep and end flush
-------------------

* **Sweep.** While a private job is at the head of the context FIFO and its
  period is not 0, a counter runs. When it reaches the period and no pass is
  running, the pass snapshots the dirty vector and the counter restarts. The
  pass issues one flush a cycle for the lowest snapshot word still pending.
  It takes the op slot whether or not a beat is waiting, so a pass costs at
  most one intake cycle per dirty word.
* **End flush.** When a private job's marker arrives, the unit takes a
  snapshot of the dirty vector in that cycle (and drops any sweep pass), then
  issues one flush a cycle for every dirty word, then the marker. The marker
  beat is held on the input until it is issued, so the next job's beats wait
  behind it. Because the dirty marks are made at issue, the end flush need
  not wait for the job's ops to leave the pipeline. Forwarding gives each
  flush the values of the ops ahead of it.
* Measured by ``make test-private-completion-large`` and
  ``test-private-completion-small`` on commits ``746bef6`` and ``9613fbf``
  (before and after the flush at -2^22), with every word
  dirty in every lane, the marker leaves 135 cycles after it arrives in the
  large build and 39 in the small build.

What the models found
---------------------

Two Murphi models (run by ``make model``) check the protocol at 2 lanes, one
private word and 2 bin sets. The message model covers csw_private, the
csw_conflict bank queues and csw_bins as atomic steps. The pipeline model
covers the stages above and the csw_bins accumulate pipeline cycle by cycle.
Each model's header says what it leaves out. Both pass (about 1.2 and 1.4
million states, 86 s and 115 s in ``make model`` on commit ``a5ef4b7``).

* The dispatcher must not start a job on a set before that set has been read
  out. Our first message model let it, and a bank saw the new job's update
  before it retired the old marker. The unit relies on that order and does
  not check it.
* The model forced the choice of where dirty marks and clears take effect.
  We do both at issue, so the end flush starts one cycle after the marker
  arrives.
* With whole-word writes the model loses a count when a pixel op on the
  sibling bin follows a word flush, which is the sibling-bin fault of the
  design review. Test ``private-model-flush-then-sibling`` repeats that
  trace at every spacing.
* Without forwarding from stage 5 the next job's first op on a word, three
  cycles after that word's last flush, sees the flushed value again. Test
  ``private-model-next-job-after-flush`` repeats it.
* The csw_bins accumulate forwarding must compare the bin set as well as the
  address. Without that the model sums one job's flush into the next job's
  set. That check belongs to the csw_bins tests.

Tests
-----

The unit testbench (``dv/units/private``) runs every case in both builds.
Stimulus changes at the falling clock edge, so the testbench gives the same
result in the event-driven simulator and in Verilator.
Its scoreboard sums everything that leaves on ``acc_*`` per bin and per side
bin, and compares it with the sum of everything sent in when the job's marker
leaves. Direct jobs are also compared beat for beat, and so are private jobs
with the sweep off, against a model of each lane's bins that gives the
threshold flushes and the end flush.

==============================  ===============================================
Test                            Case
==============================  ===============================================
``spacing``                     same-bin and sibling-bin pairs at spacing 1 to
                                8, with bubbles or other words between, also
                                across the threshold
``flush-race``                  threshold crossings beside short sweep periods
                                and just ahead of the end flush
``threshold``                   every lane lands on 2^22, 2^22 - 1, -2^22 and
                                1 - 2^22 by a last step of 1 and of 65,535,
                                then steps once more
``sweep-race``, ``end-race``    a crossing 1 to 5 cycles ahead of a sweep flush,
                                and 2 to 5 ahead of the end flush
``hot-sweep``                   a hot bin crossing its threshold with the sweep
                                off and during short sweep periods
``pipeline-full``               sweep and end flush with the output stalled
                                70% of cycles
``back-to-back``                private and direct jobs in both orders, read
                                errors, empty jobs
``random``                      mixed jobs, random weights, gaps, sweep
                                periods and backpressure
``throughput``                  4,096 random beats over every private bin,
                                sweep off, must take one beat a cycle
``completion``                  every word dirty, marker latency at most
                                ``PRIV_BINS/2 + 12`` cycles
``reset``                       reset in mid-traffic, no transfer in reset or
                                before ``init_done``, then exact sums on the
                                bins that were hot
``model-*``                     the model counterexamples above
==============================  ===============================================

``make test-private-throughput-large`` and ``test-private-throughput-small``
measured 4,096 beats in 4,096 cycles on commits ``746bef6`` and
``9613fbf``.
