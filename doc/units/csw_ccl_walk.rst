csw_ccl_walk design notes
=========================

csw_ccl_walk walks the runs of each row (``a``, from csw_ccl_runs) against
the runs of the row before (``b``, from its own run buffer) in one merge, one
step a cycle. A step compares one pair, unions the two classes when the runs
touch, and takes the run that ends first, or both when they end in the same
column. The walk keeps the class of the current ``b`` in registers and the
other open classes of the previous row on a stack, sums each chain's runs in
an accumulator, and turns unions, chain ends and completed blobs into
statistics commands for csw_ccl_stats. csw_ccl_labels holds the label pool
and the tables that the lookahead reads. The RTL is split into four files:

* ``csw_ccl_walk``: context FIFO, run intake, step logic, chain accumulator,
  command queue and job sequence.
* ``csw_ccl_walk_look``: the run buffer and the lookahead, which resolves
  every ``b`` to its class root and last-run flag before the step needs it.
* ``csw_ccl_walk_stack``: the open-class stack, its top four entries in
  flops and the rest in a RAM.
* ``csw_ccl_walk_queue``: a collapsing queue with two push ports, used for
  the run intake and the command queue.

Ports
-----

The port names and meanings are those of the CCL microarchitecture notes.
Widths are for the shipped build, with ``LABEL_WIDTH`` = ``$clog2(LABELS)``
and ``RUN_INDEX_WIDTH`` = ``$clog2(MAX_WIDTH / 2)``.

==========================  ====  =====  ================================================
Port                        Dir   Width  Use
==========================  ====  =====  ================================================
``job_push``                in    1      job dispatch, only while ``job_ready``
``job_connect8``            in    1      8-connectivity for the job
``job_ready``               out   1      the 4-entry context FIFO has room
``run_valid/ready``         in    1      run stream, ``run_ready`` depends on ``run_kind``
``run_kind``                in    2      ``RUN``, ``ROW_END`` or ``MARKER``
``run_read_error``          in    1      on a marker
``run_row``                 in    12     read only by the bound checker
``run_start``, ``run_end``  in    12     columns of the run
``run_area`` to             in    13     partial sums of the run, passed on in commits
``run_sum_value``                 to 35
``alloc_*``, ``free_*``     both  10     label pool
``parent_rd_*``             both  10     parent lookups of the lookahead
``lastrun_rd_*``            both  11     last-run index lookups of the lookahead
``lastrun_wr_*``            out   11     last-run index of every run written
``merge_*``                 out   10     one union a step at most
``row_end_*``               both  1      end-of-row work after each row walk
``rebuild_valid/ready``     both  1      pool rebuild after a stopped job
``tables_ready``            in    1      no end-of-row work or rebuild is running
``cmd_valid/ready``         out   1      statistics commands, ``cmd_*`` from a register
``cmd_kind`` to             out   2      command fields, as in the notes
``cmd_label_overflow``            to 35
==========================  ====  =====  ================================================

``job_ready``, ``run_ready``, ``cmd_valid``, ``row_end_valid`` and
``rebuild_valid`` are gated by ``rst_n``, so they are low in every reset
cycle. The label strobes and lookups come from the step and the lookahead
valid bits, which are reset at the first edge, together with csw_ccl_labels.

``MAX_WIDTH`` and ``LABELS`` are the only parameters. Coordinates stay 12 bits
for any ``MAX_WIDTH`` of 4,096 or less, and unit builds go down to
``MAX_WIDTH`` 16 and ``LABELS`` 8.

Storage
-------

==================  ================  ================================================
Array               Depth x width     Wrapper and use
==================  ================  ================================================
run buffer          2 x 2,048 x 34    two ``csw_ram_1rw`` banks by row parity, entry
                                      {start, end, label}
stack               1,024 x 21        ``csw_ram_1r1w``, entry {sor, cur, touched},
                                      depth ``MAX_WIDTH / 4``
lookahead queue     10 x 50           flops
command queue       4 x 150           flops
run intake          2 x 136           flops
==================  ================  ================================================

The walk writes row y into bank y mod 2 while the lookahead reads row y - 1
from the other bank, so each one-port bank sees at most one access a cycle.
The stack depth covers the deepest nesting of a row, because each class
below the current one has a run on either side of the classes inside it.

Job sequence
------------

A job starts when its context reaches the head of the FIFO. The walk then
runs rows 0 to ``HEIGHT``, where row ``HEIGHT`` is the final pass against an
empty row, and ends the job in one of two ways.

===========  ================================================================
State        Work
===========  ================================================================
``IDLE``     takes the next context, starts the lookahead of row 0 with no
             previous-row runs
``WALK``     steps through one row, then requests the row end and starts the
             lookahead of the next row
``FINAL``    waits for the end-of-row work of the final pass, sends
             ``MARKER``, takes the job's marker and pops the context
``DRAIN``    after a read error or a label overflow, takes the rest of the
             job's runs with no command, then sends ``MARKER`` with its flags
``REBUILD``  requests the rebuild once ``tables_ready`` is high
``SETTLE``   waits for ``tables_ready`` and pops the context
===========  ================================================================

A row's ``ROW_END`` and the job's ``MARKER`` are seen at the head of the run
stream but not taken while the row is walked. The ``ROW_END`` is taken in the
cycle after the row's last step, together with the row end request, so no run
of the next row enters before it. A ``MARKER`` without an error seen in place
of a run starts the final pass, and a ``MARKER`` with ``run_read_error``
stops the walk as soon as the received runs of the cut row have been taken.
A step that needs a label while ``alloc_exhausted`` is high is the label
overflow. It takes no effect, and the walk drains the job.

Step
----

A step needs the current ``a`` (or the end of its row), the current ``b`` (or
the end of the previous row), room for two commands, the next ``b`` when it
takes ``b``, and a label when it takes a fresh run. It never waits for the
stack, whose top entry is always in flops (see below).
The decision is one 12-bit magnitude compare of the run ends and the two
compares of the touch rule against a reach of end plus one (8-connectivity)
or end (4-connectivity), which is formed when a run is queued.

A fresh step with ``alloc_valid`` low and ``alloc_exhausted`` low waits. A
label is then free but still on its way through the label FIFO, and the
overflow rule of the interface specification counts it as free, so the walk
must wait for it rather than overflow. csw_ccl_labels describes when this
happens. The label is then being read from the FIFO's RAM, so the wait is
two cycles at most.

Two flags tell which current runs belong to the open chain: ``a_touched``
(the current ``a`` touched an earlier ``b``) and ``b_touched``. At most one
chain is open at a time, and it holds one of the current runs. The chain
ends at the step that takes its last current run when the remaining run is
not in it. A run of row y that is taken without any touch is a fresh chain
of its own.

=========================  ==============================================================
Event in the step          Outcome
=========================  ==============================================================
touch, no chain open       the chain takes the class's current root
touch, roots differ        union: ``GATHER`` of the loser, merge log entry
a taken, in the chain      its sums enter the accumulator, it is written with the
                           chain's root after this step's union
a taken, fresh             a label is taken, ``COMMIT`` with ``cmd_fresh``, written
                           with the new label
chain ends                 ``COMMIT`` of the accumulator to the chain's root
b taken, class goes on     the class register is pushed, unless the next ``b`` is of
                           the same class
b taken, last of class     ``EMIT`` and ``free_valid`` when untouched, otherwise the
                           touched flag passes to the stack top when it has the same
                           root, then the next ``b`` pops the top or starts a new class
=========================  ==============================================================

The union follows the deeper-entry rule. The class of the current ``b`` counts
as the top entry unless its only run in the row is the current one, and the
chain's class has an entry only when its root equals the stack top's current
root, because entries of one root sit next to each other on the stack. So the
chain wins when its root is on the stack or when the ``b`` class has a single
run, and the ``b`` class wins otherwise. An entry below the top never changes
its root, and the winner is a plain select between two registers.

A step produces at most two commands, a ``GATHER`` followed by a ``COMMIT``.
An ``EMIT`` comes only from a step whose ``b`` is untouched, which can
neither union nor end a chain. Over a chain there are never more commands
than steps, so a 4-entry command queue keeps one step a cycle while
``cmd_ready`` is high. The accumulator is empty at every fresh run, so the
fresh commit uses the same adder outputs as a chain commit.

Lookahead
---------

The lookahead issues one ``b`` a cycle while the lookahead queue, counting
the entries in flight, has room. Run buffer reads may run up to four entries
ahead into a hold FIFO. Parent lookups leave the hold FIFO only while
``tables_ready`` is high and no row end is requested, so they read the
table after the previous row's replay.

=========  ==========================================================
Cycle      Event, counted from the parent lookup
=========  ==========================================================
-3         run buffer read
-1         entry in the hold FIFO
0          ``parent_rd_en`` with the run's label
2          root returned, ``lastrun_rd_en`` for the root
4          last-run index returned, compared with the run's index,
           entry pushed into the lookahead queue
5          entry can be ``b`` of a step
=========  ==========================================================

Each queue entry carries the run's columns and reach, its start-of-row root,
the last-run flag and a flag that the root equals the previous entry's. After
the row's last ``b`` the lookahead sends a done entry through the same
pipeline, and an empty previous row sends only that entry. The queue has 10
entries, enough for one ``b`` a cycle with the lookups in flight.

Open-class stack
----------------

The stack holds {start-of-row root, current root, touched} for every open
class of the previous row other than the class of the current ``b``. A step
pushes, pops, or sets the top's touched flag, one of them at most. The top
four entries sit in a shift register. Every push and every change of the top
is also written to the RAM at the entry's stack position, so an entry that
drops out of the cache needs no write of its own. While the cache, counting
reads in flight, has fewer than four entries and the RAM holds more, the
stack reads the next entry below the cache, one a cycle. A read that returns
when it is no longer directly below the cache, or into a full cache, is
dropped, because the RAM still holds the entry. Pops at one a cycle leave
one cached entry at the top in the steady state.

The top entry is in flops whenever the stack holds an entry, so the step has
no wait for the stack RAM. We can show that the case cannot occur:

* Let n be the cached entries plus the reads in flight that will join the
  cache. A read is issued in every cycle in which n is below four and the
  RAM holds an entry that is neither cached nor being read, and it joins the
  cache two cycles later. A step removes at most one entry.
* Entries first reach the RAM when a push finds the cache full, with n at
  four. From then on, while an entry is left to read, n falls by one at a
  pop and rises by one whenever it is below four, so n never falls below
  three. With at most two reads in flight, at least one entry is cached, and
  with only one cached, both reads are in flight and the older one joins the
  cache in the cycle that the pop takes the top.
* When the last entry of the RAM has been read, n was at least three before
  that read was issued, so the cache holds two entries, or one with the
  older read returning, and the reads then join the cache before pops can
  empty it.
* A read is dropped only when it returns into a full cache or after a push
  into the full cache moved its place. Either way the cache held four
  entries at most two cycles before, so it still holds two or more, and the
  reads issued meanwhile bring n back to three.

The ``csw_ccl_walk_stack`` tasks of ``make formal`` prove this with SymbiYosys (PDR, unbounded)
on ``csw_ccl_walk_stack`` at 16 entries of one-bit labels, with one free
operation a cycle, pops and marks only on a stack that holds an entry, no
push into a full stack, and no wait for the top: the depth matches a
reference stack, the cache is never empty while the stack is not, and the
top entry equals the reference stack's top. Its cover task reaches a refill
in the cycle of a pop of the last cached entry and a read dropped because a
push moved its place. The walk meets the proof's assumptions by
construction: a push needs a ``b`` that is not its class's last run while a
pop or a mark needs one that is, a pop or a mark needs ``top_valid``, and the
stack is cleared only outside the row walk. The one exception is the bound
on pushes, which the stack depth covers and ``stack_bounds`` asserts. The
same proof, run on the stack with the former wait as an assumption, showed
that the wait was never taken, so taking it out changes no behaviour. The
walk checker's ``stack_top_cached`` asserts the property in every test.

Row boundary and rate
---------------------

=========  ==========================================================
Cycle      Event, counted from the last step of row y
=========  ==========================================================
0          last step
1          ``ROW_END`` taken, ``row_end_valid``, lookahead of row y + 1
           started
2          first run buffer read
4          first entry in the hold FIFO
5          first parent lookup, once ``tables_ready`` is high
9          first entry in the lookahead queue
10 or 11   first step of row y + 1
=========  ==========================================================

The run buffer read sets the refill latency when the end-of-row work of
csw_ccl_labels ends within four cycles. Otherwise the first parent lookup
follows the rise of ``tables_ready``, which comes n + 5 cycles after the row
end is taken for a replay of n unions, and the walk adds 6 cycles to that.
In ``make test-ccl-uf-row-bound-c4``, ``test-ccl-uf-row-bound-c8``,
``test-ccl-uf-row-bound-comb`` and ``test-ccl-uf-row-bound-random``, at
``MAX_WIDTH`` 4,096 and ``LABELS`` 1,024, every row met the bound of the
interface specification with ``CSW_CCL_REFILL_LATENCY`` of 16. The smallest
slack was 6 cycles on the checkerboards and the comb and 5 cycles on the
random masks, so the walk reaches a refill latency of 11 cycles with the
labels unit as it is.

=========================  ===============  ==============
Job                        Cycles a pixel   Worst row slack
=========================  ===============  ==============
checkerboard 512 x 512 c4  1.019            6
checkerboard 512 x 512 c8  1.021            6
comb 512 x 512, c4 and c8  0.271            6
=========================  ===============  ==============

The cycles count from the first run offered to the job's marker record, for
the walk, labels and statistics units alone with runs always waiting.

Hazards
-------

* The lookahead reads parent entries ahead of the walk while the walk takes
  new labels. A label freed in a row is a completed root whose runs have all
  been looked up, and losers are freed only after the next row, so no run
  still ahead carries a label that is taken again in the same row.
* A ``ROW_END`` or ``MARKER`` at the head of the run stream is held, not
  taken, until the row's walk ends. ``run_ready`` therefore depends on
  ``run_kind`` combinationally.
* ``row_end_valid`` rises combinationally in the cycle after the last step
  and then stays high from a register until it is taken.
* The step's enable depends on its own decision (it waits for the next
  ``b`` only when it takes ``b``, and for a label only at a fresh run), so
  the enable fans out to the state after the compares.
* After a stopped job the lookahead and the stack are cleared at once. Lookup
  answers still in flight are dropped by their valid bits.

Timing
------

``make synth SYNTH_UNITS=csw_ccl_walk SYNTH_BUILDS=ccl`` on commit ``db1fe49``
at the slow corner gave 8,572 cells and 10 macros, with a worst slack of 807.2 ps on the port
paths from ``alloc_valid`` to ``free_valid`` and from ``alloc_label`` to
``lastrun_wr_label`` under the 30% port budgets of the SDC. The synthesis
estimate gives the unit a shortest period of 960 ps, against 2,604 ps. The step loop is one compare
level of the run ends and the touch rule, the equality compares of the
roots, and the selects of the next state.

Verification
------------

The walk is tested with csw_ccl_labels and csw_ccl_stats in the three-unit
testbench (``dv/units/ccl_uf``), against the reference model, with the
tests ``ccl-uf-*``. On commit ``27b4b47`` we ran all 32 of them, and each
passed.
Outside the committed tests we also ran ``ccl-uf-random``, ``ccl-uf-random-pool16``,
``ccl-uf-read-error``, ``ccl-uf-c2-pool8``, ``ccl-uf-stall`` and
``ccl-uf-reset`` on 15 seeds besides their own, a job of nested arches 249
classes deep at ``MAX_WIDTH`` 1,024 on two seeds, and ``ccl-uf-smoke``
built by Verilator, with no error. The random masks of the union-find
testbench reach a stack depth of 2 only. The stack RAM is exercised by the
directed rings of ``ccl-uf-directed`` (depth 11), by ``ccl-uf-deep`` and
``ccl-uf-stack-refill``, and by the top-level test ``ccl-masks``, which
passes a depth of 16.

Four tests are written for one case each, and each fails when the walk or
label checker did not count its cover point:

=============================  ===============================================================
Test                           Content
=============================  ===============================================================
``ccl-uf-label-wait-pool8``,   two rows of single pixels that free and take labels in the order
``-pool16``, ``-full``         that empties the head of the label FIFO while a freed label is
                               still on its way (see csw_ccl_labels), so a fresh step waits; the
                               same row one take longer overflows at that take
``ccl-uf-stack-refill``        towers of arches 5 to 12 deep with seven kinds of rows below,
                               and a nest whose walk pops, pushes twice (the second into a full
                               cache) and pops again while a stack read is in flight
``ccl-uf-hold-full``           rows of joined pairs, combs and checkerboards whose row-end work
                               outlasts the first run buffer reads, with the row bound checked
=============================  ===============================================================

The bound checker (``dv/ccl/checkers/csw_ccl_walk_checker.sv``)
keeps a shadow set of the open classes of the previous row and asserts the
following:

* A previous-row run whose class is open is of the stack top's class, and a
  new class is not on the stack. Every open class is closed by its last run
  at the row end.
* The class register holds the current ``b``'s class at every step.
* The stack is empty at every row end, is never popped empty or pushed full,
  takes at most one operation a step, and holds its top entry in flops
  whenever it is not empty (``stack_top_cached``).
* ``cmd_*`` is stable while held, ``row_end_valid`` and ``rebuild_valid``
  are held until taken, every ready and valid output is low while ``rst_n``
  is low, and the label requests are quiet after a reset cycle.
* A ``ROW_END`` is taken only at the end of its row's walk, a ``MARKER``
  only at the job's end, no run behind a seen ``ROW_END``, and every taken
  run and ``ROW_END`` belongs to the walk's row.
* No request reaches csw_ccl_labels while ``tables_ready`` is low, which
  covers ``alloc_take``, ``free_valid``, ``merge_valid``, the lookups, the
  last-run writes, ``row_end_valid`` and ``rebuild_valid``. A label is taken
  only when offered and never freed in the same cycle, and no union joins a
  label with itself.
* No fresh run is taken while a chain accumulates.
* The command queue, the hold FIFO and the lookahead queue never overflow,
  and no run buffer bank is written and read in one cycle.

The checker also holds cover points for the cases that the tests must
reach. The simulator does not report cover properties, so the checker counts
each one and prints the counts as ``CSW_COVER`` lines at the end of every
run. The table gives the tests that reached each one in the run of every
CCL test (union-find, labels and top level) on commit ``27b4b47``.

===========================  ===================================================  ===============================
Cover point                  Condition                                            Reached by
===========================  ===================================================  ===============================
``stack_beyond_cache``       more than four stack entries, so the RAM holds some  ``ccl-uf-directed``,
                                                                                  ``ccl-uf-deep``,
                                                                                  ``ccl-uf-stack-refill``,
                                                                                  ``ccl-masks``
``stack_depth_16``           16 entries or more                                   ``ccl-uf-deep``, ``ccl-masks``
``stack_pop_after_push``     a pop at the step after a push                       top-level tests
``stack_refill``             an entry read from the RAM joins the cache           as ``stack_beyond_cache``
``stack_refill_at_pop``      it joins in the cycle that pops the last cached      as ``stack_beyond_cache``
                             entry
``stack_fetch_dropped``      a stack read is dropped                              ``ccl-uf-stack-refill``,
                                                                                  ``ccl-uf-deep``
``stack_fetch_moved``        it is dropped because a push moved its place         ``ccl-uf-stack-refill``,
                                                                                  ``ccl-uf-deep``
``hold_full``                the lookahead hold FIFO holds four runs              ``ccl-uf-hold-full`` and most
                                                                                  other tests
``touched_flag_down``        a touched class ends and marks the entry below       top-level tests
``chain_of_two_losers``      a ``COMMIT`` after two or more ``GATHER`` commands   top-level tests
``label_reused_in_row``      a label freed and taken again in one row             ``ccl-uf-c2-*``,
                                                                                  ``ccl-uf-label-wait-*``,
                                                                                  ``ccl-label-overflow``
``alloc_waits_for_label``    a fresh step waits for a freed label on its way      ``ccl-uf-label-wait-*`` only
``label_overflow``           an allocation with every label live                  ``ccl-uf-c2-*``,
                                                                                  ``ccl-label-overflow``
``rebuild_taken``            a rebuild after a stopped job                        ``ccl-uf-c2-*``,
                                                                                  ``ccl-read-error``
===========================  ===================================================  ===============================

A step never pushes and pops in one cycle, which ``stack_one_operation``
asserts, so the pop right after a push stands for that case. The cover point
of a stack top still being read from the RAM is gone with the wait it
covered, and ``stack_top_cached`` asserts that the state never occurs.
