csw_ccl_labels design notes
===========================

csw_ccl_labels keeps the label pool of the union-find walk and the tables
that the walk reads: the free-label FIFO with the count of live labels, the
parent table, the last-run index per row parity and the merge log per row
parity. Between rows it replays the unions of the row just walked into the
parent table and returns the losing labels of the row before to the pool.
csw_ccl_walk drives every request. The RTL is split into ``csw_ccl_labels``
(tables, replay, release, refill and control) and ``csw_ccl_labels_pool``
(the FIFO, its prefetched head and the live count).

Ports
-----

Widths are for the shipped build, with ``LABEL_WIDTH`` = ``$clog2(LABELS)``
and ``RUN_INDEX_WIDTH`` = ``$clog2(MAX_WIDTH / 2)``.

=======================  ====  =====  ================================================
Port                     Dir   Width  Use
=======================  ====  =====  ================================================
``alloc_valid``          out   1      a free label is at the head, register
``alloc_label``          out   10     that label, register
``alloc_exhausted``      out   1      every label is live, register
``alloc_take``           in    1      the walk takes ``alloc_label``
``free_valid``           in    1      the walk frees a completed root
``free_label``           in    10     that root
``parent_rd_en``         in    1      parent lookup
``parent_rd_label``      in    10     label to look up
``parent_rd_root``       out   10     its parent, two cycles after the lookup
``lastrun_rd_en``        in    1      last-run index lookup
``lastrun_rd_parity``    in    1      bank of the lookup
``lastrun_rd_label``     in    10     class root
``lastrun_rd_index``     out   11     its last-run index, two cycles later
``lastrun_wr_en``        in    1      last-run index write
``lastrun_wr_parity``    in    1      bank of the write
``lastrun_wr_label``     in    10     class root
``lastrun_wr_index``     in    11     run index within the row
``merge_valid``          in    1      the walk logs a union
``merge_parity``         in    1      parity of the row being walked
``merge_loser``          in    10     losing root
``merge_winner``         in    10     winning root
``row_end_valid/ready``  in    1      end-of-row work for ``row_end_parity``
``row_end_parity``       in    1      parity of the row just walked
``rebuild_valid/ready``  in    1      refill the pool and empty both merge logs
``tables_ready``         out   1      no end-of-row work or refill is running
``init_done``            out   1      the pool has been filled once after reset
=======================  ====  =====  ================================================

``row_end_ready``, ``rebuild_ready`` and ``tables_ready`` are the same
signal, high in the idle state. They and ``alloc_valid`` are gated by
``rst_n``, so they are low in every reset cycle. A rebuild wins over a row end requested in
the same cycle, which the walk never does and the checker refuses.

Storage
-------

Every array sits behind ``csw_ram_1r1w`` with its two-cycle read. The
shipped build maps them onto 40 ``fakeregfile_128x64`` macros. The unit
builds with ``LABELS`` 8 and 16 keep them all in flops.

==================  ================  ================================================
Array               Depth x width     Ports
==================  ================  ================================================
free labels         1,024 x 10        write for every free, read by the prefetch
parent              1,024 x 10        read by the walk or the replay, written by a
                                      take or the replay
last-run index      1,024 x 22        both parity banks side by side in one word
merge log           2 x 1,024 x 20    one RAM per parity, entry {loser, winner}
prefetch queue      4 x 10            ``csw_fifo`` in flops
==================  ================  ================================================

We pack the two last-run banks into one word per label and write each bank
under its half of the write mask. The walk reads the bank of the previous
row while it writes the bank of the current row, so a single 1R1W port pair
serves both banks and the array takes half the macros of two separate banks.
The read selects its half with the parity delayed by two cycles.

The merge log cannot be packed the same way, because a row end reads both
banks in the same cycle at different addresses.

Label pool
----------

The FIFO holds exactly the labels that are not live, each once, and hands
them out in the order they were freed. It is built in four stages, from
oldest to youngest: the head register (``alloc_valid``, ``alloc_label``),
the four-entry prefetch queue, reads in flight from the RAM, and the RAM.
A read is issued whenever the RAM holds a label and the prefetch queue,
counting the reads in flight, has room. Four entries cover the two-cycle
read, so a take every cycle is sustained.

A freed label goes to the youngest stage that keeps the order. When the RAM
is empty and no read is in flight it skips the RAM and enters the prefetch
queue, or the head register directly when the queue is empty too. When
every label is live the whole FIFO is empty, so a label freed in cycle t is
offered again in cycle t + 1. Once any label waits in the RAM, a freed label
follows it through the RAM and reaches the head in cycle t + 4 at the
earliest.

The live count goes up with each take and down with each free of a live
label (a completed root or a released loser), and ``alloc_exhausted`` is
registered from the count's next value. So a label taken in cycle t is live
from cycle t + 1, a label freed in cycle t is free from cycle t + 1, and
``alloc_exhausted`` is high exactly when every label is live, whatever the
position of the freed labels in the FIFO. ``alloc_valid`` can therefore be
low while ``alloc_exhausted`` is low, and the walk then stalls its fresh
step. The overflow rule of the interface specification counts a label as
free from the step after the walk freed it, wherever it is in the FIFO, so
this stall is required and cannot be traded for an overflow.

While the walk steps, the head can be empty with a label free when that
label is being read from the RAM. A label freed while an older one is stored
or being read goes into the RAM behind it, and the walk can reach this near
the end of the pool. In ``ccl-uf-label-wait-*`` a row starts with the head,
four prefetched labels and f - 5 stored ones, where f is the number of free
labels. The row takes f - 3 labels at one a step, which empties the RAM with
its last read in flight, frees a root, takes two, frees another and takes
two more. Each freed root followed the read ahead of it into the RAM, the
prefetch queue is now empty and the second root is still being read, so the
next take finds no label at the head and waits one cycle for it.

The unit tests of the pool take and free labels in patterns that the walk
never produces, and in them the head was never empty for more than two
cycles while the tables were ready and a label was free.

The three push sources share one port and are never active together:

* ``free_valid`` comes only while ``tables_ready`` is high.
* Released losers come only during the end-of-row work.
* The refill pushes only in the fill state.

Row end
-------

A row end with parity p starts two walks over the merge log in the cycle
after it is taken and lowers ``tables_ready`` for the duration.

* The replay reads bank p from its last entry down, one entry a cycle. Each
  entry reads ``parent[winner]`` in the cycle it leaves the log and writes
  ``parent[loser]`` two cycles later.
* The release reads bank 1 - p from its first entry up and pushes each loser
  into the FIFO. Bank 1 - p is emptied when the row end is taken, so the
  walk of the next row logs into it from the start.

=========  ==============================================================
Cycle      Event, counted from the cycle the row end is taken
=========  ==============================================================
0          counts of both banks latched, ``row_end_ready`` high
1          first log reads of both banks, ``tables_ready`` low
3          first replay entry reads the parent table, first loser pushed
5          first parent write of the replay
n + 4      last parent write, n entries in bank p
n + 5      ``tables_ready`` high
=========  ==============================================================

With m entries in bank 1 - p the release ends in cycle m + 2, so
``tables_ready`` is low for max(n + 4, m + 2) cycles, and for one cycle when
both banks are empty.

A replay read misses the writes of the two entries ahead of it. This
happens when an entry's winner lost in one of the next two unions of the
row (C1 of the design review): the read would return the winner itself and
leave the loser one lookup short of its root. The write stage therefore
compares the winner with the losers written in the two cycles before and
takes the newer match's written parent in place of the RAM data. A label
loses at most once in a row, so at most one of the two compares hits. The
loop from the parent write back into the next entry's select is two 10-bit
compares of registers and a three-input mux.

A take writes ``parent[label] = label`` in the cycle after the take. That
write always lands before the first replay read, which comes three cycles
after the row end is taken. The walk writes no other parent entry.

Refill
------

After reset, and for each rebuild, the pool is cleared and the fill state
pushes labels 0 to ``LABELS - 1`` through the normal push path, one a cycle.
``tables_ready`` and ``init_done`` rise in cycle ``LABELS`` after ``rst_n``
rises, and ``tables_ready`` in cycle ``LABELS + 1`` after a rebuild is
taken. A rebuild also empties both merge logs and sets the live count to 0.
The prefetch queue may still hold labels from before the rebuild. They are
popped and dropped in the first cycles of the fill, and the fill's own
labels go through the RAM until the queue is empty. A read in flight at the
rebuild is cancelled with the read stages. ``ccl-labels-discard-*`` rebuilds
with 0 to 4 labels queued, with and without a read in flight, and then takes
every label in order, and at ``LABELS`` 8 and 16 the head was valid again
when ``tables_ready`` rose. The parent and last-run tables are not cleared,
because each entry is written before it is read.

Verification
------------

The unit testbench (``dv/units/ccl_labels``) drives the walk side cycle by
cycle and checks every output against a model of the pool order, the live
count, the parent and last-run tables and the merge logs. Lookups are
compared two cycles after they are issued. The model applies a row end at
once, so the replay is checked against the sequential result of the unions
in reverse order. The bound checker (``dv/ccl/checkers/csw_ccl_labels_checker.sv``)
keeps a live bit and a pool bit per label and a shadow of the parent table,
and asserts the following:

* No label is taken while live or while not in the pool, and none is pushed
  twice or freed while not live.
* The live count matches the checker's, ``alloc_exhausted`` is high exactly
  when every label is live, and the FIFO holds exactly the free labels.
* The label RAM never over- or underflows, and the prefetch queue carries the
  ``csw_fifo`` checker.
* A merge log bank never holds more than ``LABELS`` entries, and a rebuild
  empties both.
* Every replay write carries the current parent of its winner.
* After reset and after each rebuild the pool holds every label, within
  ``LABELS + 32`` cycles.
* No request is taken while ``tables_ready`` is low, which covers
  ``alloc_take``, ``free_valid``, ``merge_valid``, ``row_end_valid``,
  ``rebuild_valid`` and ``parent_rd_en``. The last-run ports are not
  restricted, because the row end does not use them.
* The ready and valid outputs are low while ``rst_n`` is low, the outputs
  stay quiet through a reset, and ``alloc_label`` is held until taken.

The checker counts its cover points and prints the counts as
``CSW_COVER`` lines at the end of every run. In the run of every CCL test on
commit ``27b4b47`` they were reached as follows.

===========================  ===============================================  ==============================
Cover point                  Condition                                        Reached by
===========================  ===============================================  ==============================
``replay_forwarded``         a replay write takes its parent from an entry    ``ccl-uf-c1``,
                             still in flight (the C1 case)                    ``ccl-uf-random*``, top-level
                                                                              tests
``free_label_in_transit``    a label is free but not at the head while the    ``ccl-labels-random-*``,
                             tables are ready                                 ``ccl-labels-reset-*``,
                                                                              ``ccl-uf-label-wait-*``
``rebuild_taken``            a rebuild                                        ``ccl-uf-c2-*``,
                                                                              ``ccl-read-error``
``pool_discard``             a label left in the prefetch queue is dropped    ``ccl-labels-discard-*``,
                             after a rebuild                                  ``ccl-uf-read-error``,
                                                                              ``ccl-read-error``
``pool_discard_four``        the same with all four entries queued            as ``pool_discard``
===========================  ===============================================  ==============================

=========================  ============================================================
Test                       Content
=========================  ============================================================
``ccl-labels-basic-*``     allocation, lookups, both last-run banks, two rows of unions,
                           a loser freed one row later, rebuild, the pool drained in
                           order at ``LABELS`` 16 and 1,024
``ccl-labels-replay-*``    A->B then B->C in one row with 0 to 5 other unions between,
                           chains of three and four, a chain through the whole pool where
                           each winner loses in the next union, and two interleaved
                           chains where it loses two unions later
``ccl-labels-free-*``      the checkerboard rows of C2: one take a cycle, then a free and
                           a take at the next step, then both in one cycle, and the
                           overflow with every label live, at ``LABELS`` 8 and 16
``ccl-labels-exhaust-*``   every label live, frees one at a time, losers held until
                           the row after next
``ccl-labels-random-*``    400 rows of random takes, frees, unions, lookups and last-run
                           traffic, several requests in one cycle, rows ended together
                           with lookups and unions, 5% rebuilds (30 rows at 1,024)
``ccl-labels-reset-*``     the random traffic with a reset of 1 to 10 cycles at row 200
                           and a take in the first cycle the tables are ready
``ccl-labels-discard-*``   rebuilds with 0 to 4 labels in the prefetch queue, with and
                           without a read in flight, each followed by every label taken in
                           order, at ``LABELS`` 8 and 16; fails unless four queued labels
                           were dropped
=========================  ============================================================

The tests print the fill time, the head stalls and the row-end overhead as
``CSW_MEASURE`` lines. ``make test-ccl-labels-random-16`` and the other
random and reset tests measured a fill of ``LABELS`` cycles, at most two
cycles in a row without an offered label while one was free
(``ccl-labels-random-16`` and ``ccl-labels-random-full``), and ``tables_ready`` low
for at most four cycles beyond the longer of the replay and the release.

Synthesis
---------

``make synth SYNTH_UNITS=csw_ccl_labels SYNTH_BUILDS=ccl`` builds the unit
alone with its shipped parameters at the slow corner, with 30% of the period
taken by every input. On commit ``db1fe49`` it met 2,604 ps with 1,311 ps of slack, in 2,156 cells
and 40 register-file macros. The worst path runs from ``free_label`` through
the push routing into the head register, and the estimate gives the unit a
shortest period of 500 ps.
