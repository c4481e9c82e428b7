Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. A second set of cases came later from a reading of
the plan and the requirements. Each row below is a case that broke the plan,
its severity, what we changed, and the test or run that covers it.

First review
------------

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
     - COVER_R1
   * - R2
     - Two bins share a private word. An op on bin 11 that reads the word
       before the op on bin 10 writes it back wrote the old bin 10 and lost a
       count.
     - high
     - A pixel op writes only its own half of the word, and forwarding is per
       bin. A word flush writes both halves.
     - COVER_R2
   * - R3
     - An empty job (bad descriptor) has nothing to read out or write, so its
       set was never freed and the job never retired. Every later job hung.
     - high
     - An empty job frees its set when its marker has drained, and retires
       right after the job ahead of it.
     - COVER_R3
   * - R4
     - A full spectral job read its 256 phase bins at one a cycle for the
       combine and needed about 555 cycles from the last pixel to completion.
     - high
     - The combine runs at the readout width, four terms a cycle in the large
       build, one pair at a time.
     - COVER_R4
   * - R5
     - Tile widths below ``LANES`` were rejected, and a group spanning three
       tile columns would be misbinned.
     - medium
     - Each lane gets its tile column from a boundary mask and a prefix count,
       so any tile width from 1 runs at one group a cycle.
     - COVER_R5
   * - R6
     - Bank queues of depth 4 gave 9 to 10 pixels a cycle on 4,096 random
       bins, below the target of 10.
     - medium
     - Depth 8, and admission counts the entry that the bank pops in the same
       cycle.
     - COVER_R6
   * - R7
     - A sweep pass stalls intake for every dirty word, so a period of 1,024
       cycles cut a random 256-bin job to about 14 pixels a cycle.
     - medium
     - The sweep is off after reset. Sweep ops take idle slots first. The
       specification states the cost of a pass and a period that keeps the
       target.
     - COVER_R7
   * - R8
     - With lanes tied to bus positions, an unaligned 8-bit row of 256 pixels
       took 18 groups.
     - medium
     - csw_fetch realigns each row into groups of consecutive pixels. The
       specification states the extra beat of an unaligned row.
     - COVER_R8

Second review
-------------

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
     - The next job's first read is issued only after every beat of the
       failed job's bursts has arrived.
     - COVER_S1
   * - S2
     - Nothing bounded the completion records. With software slow to pop, a
       full completion queue would drop records of finished jobs.
     - high
     - Sixteen completion entries, one reserved at dispatch and released at
       pop. Dispatch waits when none is free.
     - COVER_S2
   * - S3
     - A full spectral job with 8-bit pixels has two groups per beat and 8
       cycles per group. Beats buffered in fetch when the last beat is
       accepted pushed completion past 400 cycles.
     - medium
     - csw_fetch accepts a new beat only when at most one complete group is
       waiting inside it.
     - COVER_S3
