Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. Each row below is a case that broke the plan, its
severity, what we changed, and the test or run that covers it.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - Per-tile side bins in the shared store made ``T*(B+2) <= 4096`` the
       limit, so a single 4,096-bin tile and a 4x4 grid of 256 bins were
       rejected.
     - high
     - Underflow and overflow are two side bins per set, outside the bin
       array. Any ``T*B`` up to the shared bin count is accepted.
     - ``top-large-hist-full-bins`` and ``top-small-hist-full-bins`` (one tile, and a 4x4 grid); the scoreboard checks that every histogram job's bins and side bins sum to its pixel count
   * - R2
     - Two bins share a private word. An op on bin 11 that reads the word
       before the op on bin 10 writes it back wrote the old bin 10 and lost a
       count.
     - high
     - A pixel op writes only its own half of the word, and forwarding is per
       bin. A word flush writes both halves.
     - ``private-spacing-*`` and ``private-model-flush-then-sibling-*`` (unit); ``top-*-hist-private`` and ``top-*-spectral-random`` (N = 6 and 62 among all even N)
   * - R3
     - An empty job (bad descriptor) has nothing to read out or write, so its
       set was never freed and the job never retired. Every later job hung.
     - high
     - An empty job frees its set when its marker has drained, and retires
       right after the job ahead of it.
     - ``top-*-bad-descriptors``, ``top-*-mixed``; ``out-empty-*`` (unit: empty jobs on both set parities, two and three in a row)
   * - R4
     - A full spectral job read its 256 phase bins at one a cycle for the
       combine and needed about 555 cycles from the last pixel to completion.
     - high
     - The combine runs at the readout width, four terms a cycle in the large
       build, one pair at a time.
     - ``top-*-measure-spectral`` and ``top-*-measure`` (completion latency); ``out-latency-*`` (unit). The small build misses the limit on the full spectral job, see the known issues
   * - R5
     - Tile widths below ``LANES`` were rejected, and a group spanning three
       tile columns would be misbinned.
     - medium
     - Each lane gets its tile column from a boundary mask and a prefix count,
       so any tile width from 1 runs at one group a cycle.
     - ``top-*-hist-tiles`` (tile widths 1, 2, 3, 15, 16, 17 with remainders); ``index-histogram-*`` (unit)
   * - R6
     - Bank queues of depth 4 gave 9 to 10 pixels a cycle on 4,096 random
       bins, below the target of 10.
     - medium
     - Depth 8, and admission counts the entry that the bank pops in the same
       cycle.
     - ``top-*-measure`` (``random-shared-bins``); ``conflict-throughput-*`` (unit)
   * - R7
     - A sweep pass stalls intake for every dirty word, so a period of 1,024
       cycles cut a random 256-bin job to about 14 pixels a cycle.
     - medium
     - The sweep is off after reset. The specification states the cost of a
       pass (one intake cycle per dirty word) and a period that keeps the
       target.
     - ``top-*-measure`` (``random-priv-bins`` at reset values and ``random-priv-bins-sweep``); ``top-*-hist-sweep`` and ``private-hot-sweep-*`` for short periods
   * - R8
     - With lanes tied to bus positions, an unaligned 8-bit row of 256 pixels
       took 18 groups.
     - medium
     - csw_fetch realigns each row into groups of consecutive pixels. The
       specification states the extra beat of an unaligned row.
     - ``top-*-hist-offsets`` (every byte offset, every pixel width); ``top-*-measure`` (``unaligned-8bit``); ``fetch-random-*`` (unit)

Later cases
-----------

Four more cases that broke the plan came up after the review. They are kept
here in the same form.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - S1
     - After a read error early in a long job, fetch stops issuing and the
       next job is dispatched. Its beats follow on the same ID, and the read
       side, which mirrors the failed job's full walk, drops them as the
       failed job's. The next job loses pixels and hangs.
     - high
     - From the error on, no read is issued until every beat of the failed
       job's bursts has arrived. Reads of the next job issued before the error
       are tracked as that job's.
     - ``top-*-read-error`` (errors on the first, last and random beats with the next job queued); ``fetch-error-*`` (unit, 60 long jobs); the memory model flags any read of the next job issued early
   * - S2
     - Nothing bounded the completion records. With software slow to pop, a
       full completion queue would drop records of finished jobs.
     - high
     - Sixteen completion entries, one reserved at dispatch and released at
       pop. Dispatch waits when none is free.
     - ``regs-dispatch-*`` and ``regs-done-*`` (unit: dispatch held with every completion entry taken); ``top-*-queue-overflow``
   * - S3
     - A full spectral job with 8-bit pixels has two groups per beat and 8
       cycles per group. Beats buffered in fetch when the last beat is
       accepted pushed completion past 400 cycles.
     - medium
     - csw_fetch accepts a new beat only when at most one complete group is
       waiting inside it.
     - ``top-large-measure-spectral`` (N = 64, 8 pairs, 8-bit pixels); ``fetch-held-*`` (unit: groups left in fetch after the last beat)
   * - S4
     - A read error beat taken in a cycle in which the address walker could
       load a burst. The hold on new bursts starts a cycle later, so a burst
       of the failed job (or of the next job, on a drain by walk) was shown
       one cycle after the error while the failed job still had beats to
       come. No beat went to the wrong job.
     - low
     - The error beat also blocks a load in its own cycle.
     - ``csw_fetch.strict`` in ``make formal`` (bounded, depth 16); ``formal-sim-fetch``, which fails on any breach of the rule

Review of the CCL plan
----------------------

The plan of the CCL block was reviewed in the same way before any design
work, by a reviewer who worked masks through a model of the walk against a
flood fill. Each row below is a case that broke the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - C1
     - The end-of-row replay reads a parent through a two-cycle read. In an
       8-connected mask of 4 x 13 (rows ``1000011101011``,
       ``1110100101101``, ``1001011110000``, ``1111111110000``) row 2 logs
       A->B and then B->C. The replay of A->B read the parent of B before
       B->C had landed, so A resolved to the dead label B, the next row
       pushed B and never popped it, and the blob of area 30 was never
       written.
     - high
     - The replay forwards the parents of its own entries still in flight.
       A checker asserts that the open-class stack is empty at every row
       end.
     - ``ccl-uf-c1`` (this mask in both connectivities, alone and inside
       random jobs); ``ccl-labels-replay-16`` and ``ccl-labels-replay-full``
       (unit: A->B then B->C at every spacing); the random union-find tests,
       whose row cover counts a winner that loses later in the same row;
       the ``csw_ccl_labels`` proofs of ``make formal`` (every replay write
       and every loser's parent against a sequential replay of the log, by
       induction at 8 labels)
   * - C2
     - Overflow was declared when an allocation found the free FIFO empty. In
       a 4-connected checkerboard of 2 rows on a pool of 8 labels, row 1
       frees a label and allocates one at the next step. Back to back the
       freed label was not yet readable and the job overflowed, while a few
       cycles of write backpressure let it pass, so the result depended on
       timing.
     - high
     - A completed root is freed at the step that finds it complete and
       counts as free from the next step. An allocation waits for a label
       still on its way through the FIFO, and overflow is declared only when
       every label is live. The interface specification states the rule and
       the run count below which it cannot happen.
     - ``ccl-uf-c2-pool8`` (2 x 16 passes, 2 x 18 overflows in row 0, with
       and without record stalls); ``ccl-uf-c2-full`` (2 x 2,048 passes and
       2 x 2,050 overflows on 1,024 labels); ``ccl-labels-free-8`` and
       ``ccl-labels-exhaust-8`` (unit); ``ccl-label-overflow`` (top level, a
       4,096-wide checkerboard); ``ccl-uf-label-wait-pool8``, ``-pool16``
       and ``-full`` (an allocation that waits for a label on its way
       through the FIFO, and one more take that overflows); the
       ``csw_ccl_labels`` proofs of ``make formal`` (no label taken while
       live, the pool whole between jobs and after every rebuild)
   * - C3
     - The per-row cycle bound left out the release of the previous row's
       losing labels and the refill of the lookahead. In a 512 x 512
       8-connected checkerboard row 2 needed 255 more cycles than the bound.
     - medium
     - Losers are released in parallel with the replay, and the bound is
       ``R(y) + R(y-1) + max(M(y-1), M(y-2)) + L`` with L = 16 in the
       specification.
     - ``ccl-uf-row-bound-c4``, ``ccl-uf-row-bound-c8``,
       ``ccl-uf-row-bound-comb`` and ``ccl-uf-row-bound-random`` (every row
       checked against the bound); ``ccl-measure-checkerboard`` (top level,
       both connectivities); ``csw_ccl_uf.progress`` in ``make formal`` (the
       row bound and the label unit's row-end time, bounded at depth 40 at 8
       labels and rows of 8)

Review of the HDR plan
----------------------

The plan of the HDR block was reviewed in the same way before any design
work, by one reviewer who worked jobs through queue and arithmetic models.
The reviewer found the throughput targets, the latency margin, the write
response budget, the blend widths, the RAM sizes, the 25-bit counts, the
in-place ordering within a job, height 1, the barrier, the set lock count,
the completion reservation and bad descriptors sound.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - H1
     - E = 1 without denoise on a 1,024 x 256 frame. Reads arrive at 16
       pixels a cycle while the lanes take 8, so issue filled the whole
       landing buffer. At the last read beat about 56 landed slices were
       still waiting, and the job completed about 1,180 cycles after it
       against 400.
     - high
     - Issue is paced to the lanes. A slice of n pixels goes out no sooner
       than n / 8 cycles after the slice before, which keeps the landed data
       to about one slice ahead of the lanes.
     - ``hdr-measure-latency`` (E = 1 to 4, with and without denoise, at
       120-cycle read and write latency, against W / 8 + 272 cycles, 306
       measured for each); ``hdr-fetch-rows`` (the fetch unit's marker
       within 40 cycles of a job's last read beat while its groups are
       taken as the denoise unit takes them); the spacing of slice starts,
       checked in every fetch unit test
   * - H2
     - Job A (E = 1, no denoise, all 8 banks) followed by job B (E = 4 with
       denoise, one bank a stream). B's first exposure landed in bank 0,
       which still held A's unread slices, so A's output was corrupted, or B
       stalled under a sharing rule the plan did not give.
     - high
     - One ring of 64 burst slots in issue order for every job. Slot n sits
       in bank n mod 8, a slice takes consecutive slots so its bursts sit in
       distinct banks, and slots are freed in order.
     - ``hdr-alternate`` (E = 1 without and E = 4 with denoise back to back,
       word for word); ``hdr-random`` and ``hdr-mixed``; ``hdr-fetch-mix``
       and ``hdr-fetch-switch`` (slot order and bank use for every stream
       mix and at job boundaries between two mixes, checked by the fetch
       unit testbench and its checker)
   * - H3
     - Width 16 with denoise. The slice's previous-frame words fit in its
       first burst and the second would have had no bytes. Skipping it left
       a group waiting forever, and issuing one beat never freed its slot,
       hung after 8 to 16 rows and read past the frame on the last row.
     - high
     - A previous-frame burst is issued only for a half of the slice that
       holds pixels. Slots are taken per burst issued, and a group waits only
       on the bursts it reads.
     - ``hdr-widths`` (widths 16, 48, 1,040 and 4,000 with denoise for E = 1
       and 4, with every read checked against the frames);
       ``hdr-fetch-widths`` (every partial last slice, and the same widths
       in the fetch unit alone)
   * - H4
     - E = 2 with a read error on the first beat of row 200. Rows up to about
       198 were already written, yet two sections of the plan said that a
       failed job writes nothing and a third said it writes a prefix, so no
       test could be written.
     - medium
     - The job writes the exact raster-order prefix whose windows arrived,
       ending on a group boundary, and retires after its last write
       response. The interface specification gives the group where the
       prefix ends.
     - ``hdr-read-error``, ``hdr-read-error-long`` and
       ``hdr-read-error-follow`` (failed bursts at random beats, and clean
       jobs behind failed ones) and ``hdr-read-error-edges`` (the first and
       last beat of a row and of a frame), each prefix checked word for word
       with nothing written after it; ``hdr-fetch-error``,
       ``hdr-fetch-follow`` and ``hdr-tnr-errors`` (unit tests)
   * - H5
     - The denoise state is the integer output, so it does not move while
       ``|acc - p| < 128 / b``. With about 1 LSB of merged noise, 8 frames
       left 0.93 of the noise at b = 32 and 0.54 at b = 64, and no table
       reached the target of 0.5.
     - medium
     - The interface specification states the dead zone and the scale that
       avoids it: denoised jobs run the longest exposure at a gain of at
       least 4.0.
     - ``hdr-scene-noise`` (1 raw LSB of noise, gain 4.0, 8 frames, printing
       the measured ratio, 0.381)
