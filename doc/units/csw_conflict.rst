csw_conflict
============

csw_conflict takes one update beat a cycle from csw_private, merges lanes that
hit the same bin, and hands the survivors to csw_bins through one queue per
bank. Underflow and overflow updates leave on the side outputs. The unit is
``rtl/csw_conflict.v`` with the bank queue in ``rtl/csw_conflict_queue.v``.

Ports
-----

The streams are the accumulate updates and bank queues of the
microarchitecture notes. Widths for the two builds:

====================  ===================================  =====  =====
Port                  Width                                Large  Small
====================  ===================================  =====  =====
``acc_bin``           ``LANES x BIN_INDEX_WIDTH``          16x12  4x10
``acc_weight``        ``LANES x UPDATE_WIDTH``             16x28  4x26
``bank_addr``         ``BANKS x BANK_ADDR_WIDTH``          16x8   8x7
``bank_weight``       ``BANKS x MERGE_WIDTH``              16x32  8x28
``side_weight``       ``2 x MERGE_WIDTH``                  2x32   2x28
====================  ===================================  =====  =====

``acc_ready`` comes from a register. It is low in the first cycle after reset
and while the input skid buffer holds a second beat.

Pipeline
--------

================  =====  ===========================================================
Stage             Cycle  Work
================  =====  ===========================================================
input skid        0      two-entry skid buffer (``csw_skid``), registered ready
A to B            1      all-pairs compare, group heads, carry-save sums per lane
B to C            2      carry-propagate add, zero drop, bank and address split,
                         same-bank matrix
C (admission)     3+     rank, admission against queue space, replay of the rest
queue             4+     entry at the bank output one cycle after admission
================  =====  ===========================================================

A beat with no conflict reaches a bank output four cycles after it is
accepted. Stages A and B advance whenever the next stage is free, so bubbles
are squeezed out while stage C replays.

Merge
-----

* Lanes i < j are in one group when both are valid and either both are value
  lanes on the same bin, or both carry the same side bit (the bin is then
  ignored). There are ``LANES*(LANES-1)/2`` comparators (120 and 6).
* The head of a group is its lowest lane. Lane i sums itself and every later
  lane of its group in a chain of 3:2 compressors over ``MERGE_WIDTH`` bits.
  The chain is one full adder deep per lane (15 in the large build), so the
  carry-propagate add is left to the next stage and neither stage holds more
  than one 32-bit add.
* Sums are exact. ``MERGE_WIDTH`` holds ``LANES`` weights of ``UPDATE_WIDTH``
  bits, including every lane at the most negative weight.
* A merged sum of 0 is dropped, for value and side groups alike. No entry or
  side update with weight 0 leaves the unit.
* A marker beat carries no lanes. Any lane bits on a marker beat are ignored.

Bank admission
--------------

Value survivors go to bank ``bin mod BANKS`` at address ``bin / BANKS``. Each
bank has an 8-entry flop queue.

* The space of a queue is ``8 - count``, plus 1 when the bank pops in the same
  cycle.
* A lane's rank is the number of still-remaining lanes below it that go to the
  same bank. A lane is admitted when its rank is below its queue's space. The
  admitted lanes of one bank therefore have ranks 0, 1, 2 and so on, and rank r
  is written to slot ``tail + r``. A queue can take up to 8 entries in one cycle.
* Lanes that are not admitted stay in stage C and try again next cycle. The
  beat leaves stage C in the cycle its last lane is admitted.
* The loop of rank popcount, compare with space and update of the remaining
  mask closes in stage C within one cycle. The same-bank matrix is registered
  in stage B, so the loop reads only registers and ``bank_ready``.

Note that ``bank_ready`` reaches the admission logic and the queue write
enables in the same cycle. csw_bins should drive it from a register.

Side bins and markers
---------------------

* A beat's merged underflow and overflow sums are driven on ``side_valid`` and
  ``side_weight`` in the cycle after the beat leaves stage C, with
  ``side_set``. The marker behind the beat is admitted one cycle later at the
  earliest, so every side update reaches csw_bins before its marker leaves any
  queue.
* A marker waits in stage C until every queue has space (counting pops), then
  enters every queue in the same cycle with its ``read_error`` bit.
* The set bit starts at 0 after reset and toggles when a marker is admitted.
  Entries and side updates carry the set of their job.

Reset
-----

Reset is synchronous. The valid bits of every stage, the queue pointers and
counts, the set bit and ``side_valid`` are reset. After a reset edge
``acc_ready``, ``bank_valid`` and ``side_valid`` are low. Data registers are
not reset.

Verification
------------

The testbench in ``dv/units/conflict/`` runs each scenario on both builds
against a model that groups each beat's lanes by bin and side class. The
scoreboard checks the sum of every bin of a bank when that bank pops a job's
marker, the set and read-error bit of every entry and marker, and the side
updates one by one in order. The bound checker ``csw_conflict_checker``
asserts the hold of both handshakes, queue occupancy within 8, space for a
marker in every queue, the set order per bank, nonzero weights and the idle
outputs after reset.

=========================  =========================================================
Test                       Content
=========================  =========================================================
``conflict-merge-*``       every lane on one bin, pairs, one group of each size,
                           side lanes mixed with value lanes, groups that cancel,
                           full-scale weights of one sign; ``bank_ready`` low 30%
                           in alternate phases
``conflict-replay-*``      sixteen (small: four) distinct bins in one bank, two
                           banks, random and merge beats; ``bank_ready`` low 0 to
                           90% per bank, gaps in ``acc_valid``, frequent markers
``conflict-throughput-*``  200 flat beats at one beat a cycle, then 4,000 beats
                           of random bins with ``bank_ready`` high
``conflict-reset-*``       reset with beats and queue entries in flight, then a
                           beat in the first cycle after reset
=========================  =========================================================

Measured surviving updates per cycle on random bins over all shared bins,
``bank_ready`` always high, 4,000 beats (the throughput test fails below 12
and 3):

=====================  ===========  ===========
Result                 Large build  Small build
=====================  ===========  ===========
updates a cycle        12.67        3.99
flat beats a cycle     1            1
=====================  ===========  ===========

The tests also build and pass under Verilator with ``--timing --assert``.
Timing at 384 MHz has not been checked by synthesis yet. The stage contents
above follow the budget of one 32-bit add per stage.
