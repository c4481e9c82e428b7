csw_conflict
============

csw_conflict takes one update beat a cycle from csw_private, merges lanes that
hit the same bin, and hands the survivors to csw_bins through one queue per
bank. Underflow and overflow updates leave on the side outputs. The unit is
``rtl/csw_conflict.v`` with the bank queue in ``rtl/csw_conflict_queue.v`` and
the carry-save tree of the merge in ``rtl/csw_conflict_tree.v``.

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

``UPDATE_WIDTH`` is ``PRIV_WIDTH + log2(LANES)`` and ``MERGE_WIDTH`` is
``UPDATE_WIDTH + log2(LANES)``. ``PRIV_WIDTH`` is a parameter (default 24,
the private value width) that both builds leave at its default. The formal
harness narrows it. The other width parameters of the module header follow
from ``LANES``, ``SHARED_BINS``, ``BANKS`` and ``PRIV_WIDTH`` and are never
set.

``acc_ready`` comes from a register. It is low in the first cycle after reset
and while the input skid buffer holds a second beat.

Pipeline
--------

================  =====  ===========================================================
Stage             Cycle  Work
================  =====  ===========================================================
input skid        0      two-entry skid buffer (``csw_skid``), registered ready
A to B            1      all-pairs compare, group heads, carry-save sums per lane
B to C            2      carry-propagate add, zero test, side lane select, bank and
                         address split
C (admission)     3+     bank match matrix, rank, rank select per bank, admission
                         against queue space, replay of the rest
queue             4+     entry at the bank output one cycle after admission
side output       4+     side weights selected from stage C, one cycle after the
                         beat leaves stage C
================  =====  ===========================================================

A beat with no conflict reaches a bank output four cycles after it is
accepted. Stages A and B advance whenever the next stage is free, so bubbles
are squeezed out while stage C replays.

Stage C holds two beats. The beat being admitted keeps its loop state in
narrow registers (``c_valid_reg``, ``c_marker_reg``, ``c_read_error_reg``,
``c_remaining_reg``, ``c_bank_reg``), and the beat behind it waits with its
own copy (``c_waiting_reg`` and the ``wait_*`` registers). The wide payload of
both (merged weights, addresses and side lane bits) sits in two slots, and
``c_slot_reg`` points at the slot being admitted.

* A slot is written from stage B in every cycle in which it is empty, so its
  enable comes from registers only.
* Stage B hands its beat over when the waiting slot is empty and holds it
  otherwise. Its enable, and the input skid buffer's, are therefore
  ``!(b_valid_reg && c_waiting_reg)`` and never see the admission result.
* When the beat being admitted leaves, the loop registers load the waiting
  beat, or the stage B beat when none waits, and ``c_slot_reg`` toggles. Only
  these 85 (large) loop register bits take the beat-leaves decision as their
  enable.

An idle stage C takes a stage B beat straight into the admission slot, so
the latency is unchanged. At one beat a cycle the slots alternate and the
waiting slot stays empty.

Merge
-----

* Lanes i < j are in one group when both are valid and either both are value
  lanes on the same bin, or both carry the same side bit (the bin is then
  ignored). There are ``LANES*(LANES-1)/2`` comparators (120 and 6).
* The head of a group is its lowest lane. Lane i sums itself and every later
  lane of its group in a tree of 3:2 compressors over ``MERGE_WIDTH`` bits
  (six full adders deep for 16 operands). The carry-propagate add is left to
  the next stage, so neither stage holds more than one 32-bit add.
* Stage B tests a sum for 0 on the carry-save pair itself. The pair adds to 0
  exactly when every bit of ``sum ^ carry`` equals the OR of ``sum`` and
  ``carry`` one bit lower (0 at bit 0). The keep bits therefore do not wait for
  the carry chain.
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
  same bank, so the remaining lanes of one bank hold ranks 0, 1, 2 and so on.
  The same-bank matrix is compared from ``c_bank_reg`` inside stage C, which
  saves holding it in both stage C copies.
* Each queue has four push ports (``PUSH_PORTS``, four in both builds). Port r
  selects the lane of rank r of its bank from a one-hot lane mask. Rank r is
  taken when it is below the space, or equal to it while the bank pops. Taken
  rank r is written to slot ``tail + r``. Slots s and s + 4 can only hold the
  same rank, so the rotation to slots is one 4:1 mux per pair of slots.
* Lanes that are not admitted stay in stage C and try again next cycle. The
  beat leaves stage C in the cycle its last lane is admitted. Lanes of rank 4
  and above always wait at least one cycle.
* The loop of rank popcount, compare with space and update of the remaining
  mask closes in stage C within one cycle. The lane masks, the space and the
  payload words come from registers or a 2:1 slot select. ``bank_ready`` only
  gates the rank equal to the space, the queue write enables, the count and
  pointer update, the marker push and the stage C loop registers.

Four ports need about half the crossbar inputs of a full eight-slot write
(58 lane inputs and 16 rotation inputs per bank against 128). On random bins
some bank receives more than four lanes of one beat in about 4% of beats, and
the rate stays above 12.5 updates a cycle. With two ports the throughput test
measured 8.68 updates a cycle, below the target.

Side bins and markers
---------------------

* A beat's merged underflow and overflow sums are driven on ``side_valid`` and
  ``side_weight`` in the cycle after the beat leaves stage C, with
  ``side_set``. Stage B registers which lane heads each side class (at most
  one each), and the side output register selects its weight from stage C.
  The marker behind the beat is admitted one cycle later at the earliest, so
  every side update reaches csw_bins before its marker leaves any queue.
* A marker waits in stage C until every queue has space (counting pops), then
  enters every queue in the same cycle with its ``read_error`` bit.
* The set bit starts at 0 after reset and toggles when a marker is admitted.
  Entries and side updates carry the set of their job.

Reset
-----

Reset is synchronous. The valid bits of every stage, ``c_waiting_reg``,
``c_slot_reg``, the queue pointers and counts, the set bit and ``side_valid``
are reset. After a reset edge
``acc_ready``, ``bank_valid`` and ``side_valid`` are low. Data registers are
not reset.

Verification
------------

The testbench in ``dv/units/conflict/`` runs each scenario on both builds
against a model that groups each beat's lanes by bin and side class. The
scoreboard checks the sum of every bin of a bank when that bank pops a job's
marker, the set and read-error bit of every entry and marker, and the side
updates one by one in order. The bound checker ``csw_conflict_checker``
asserts the hold of both handshakes, known queue counts and ``bank_ready``,
a waiting beat only behind an active one and kept until that one leaves,
stage B held while the waiting slot is full,
queue occupancy within 8, space for a marker in every queue, the set order per
bank, nonzero weights and the idle outputs after reset. An undriven queue
input turns the counts unknown right after reset and fails
``bank_state_known`` in every test.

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
``conflict-stress-*``      queues held full: every lane in bank 0 or in one bank,
                           most lanes in bank 0, two banks; ``bank_ready``
                           toggling every cycle or every 2 to 4 cycles per bank
                           with its own phase, then low 70% and 95%; single
                           markers and runs of three markers
=========================  =========================================================

Measured surviving updates per cycle on random bins over all shared bins,
``bank_ready`` always high, 4,000 beats (the throughput test fails below 12
and 3), by ``make test-conflict-throughput-large`` and
``test-conflict-throughput-small`` on commit ``746bef6``:

=====================  ===========  ===========
Result                 Large build  Small build
=====================  ===========  ===========
updates a cycle        12.62        3.99
flat beats a cycle     1            1
=====================  ===========  ===========

The tests also build and pass under Verilator with ``--timing --assert``.

Timing and area
---------------

We synthesize the unit alone with each build's parameters at the slow corner
and 2,604 ps. The figures come from ``make synth-csw_conflict.<build>``, run
by ``make pnr`` on commit ``9b7a6eb``:

=====  ===========  ======  =========
Build  Worst slack  Cells   Registers
=====  ===========  ======  =========
large  1,037 ps     83,690  9,786
small  1,141 ps     17,611  3,459
=====  ===========  ======  =========

Every one of the 200 worst endpoints of the large build starts at
``bank_ready`` with the 781 ps input budget. They end at the bank queue
storage, pointers and counts (113), the stage C registers (85) and the side
output (2). The bank queue storage (16 x 8 entries of 43 bits) and the lane
to rank crossbar are about half of the large build's cells.

In the whole large design (``make synth SYNTH_BUILDS=large`` on commit
``cd81442``) no endpoint of the unit is among the 200 worst, whose slack
reaches 1,165 ps. The second payload slot costs about 600 registers. The
admission result must not reach the enables of the wide stage B and input
skid registers, because in the whole design that fan-out missed the period
by 215 ps.
