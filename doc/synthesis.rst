Coswig-HIST synthesis and timing
================================

We synthesize for ASAP7 with the RVT cells at the slow corner (SS libraries)
and time at 384 MHz, a period of 2,604 ps. The shared bins use the
``fakeregfile_128x64`` register file of the ASAP7 platform. The clock is never
relaxed to make a path fit. A path that fails is fixed in the RTL, mostly by
adding a pipeline stage.

Two units changed in the last read of the RTL before release 1.0.
csw_fetch widened its row byte and beat counts, sized a format register by
the format width and dropped an unused branch of its address walker
(commits ``a79e932``, ``e26e51b`` and ``de8a7f8``), and csw_private also
flushes a bin whose new value is exactly -2^22 (commits ``c152664`` and
``48518f1``). Every layout run below was repeated on commit ``84abbf8``,
which holds the fetch change and the first private one, and the csw_private
layouts, whole-design synthesis and gate-level runs again on ``48518f1``,
the RTL of the release.

After the release, csw_private moved its forwarding compares one stage
earlier to restore the small build's margin (commit ``af8a5f3``), with no
change at its ports. The whole-design synthesis and the csw_private unit
synthesis and layouts were repeated on that commit. The gate-level runs
were not.

csw_bins then split the add of its side bins into carry-select parts, as its
bank add already was (commit ``557be14``), again with no change at its
ports. The whole-design synthesis and the csw_bins unit synthesis and
layouts were repeated on that commit. The gate-level runs were not.

Constraints
-----------

One SDC (``syn/csw_hist.sdc``) serves synthesis and layout, for the whole
block and for every unit alone.

=========================  ====================================================
Item                       Value
=========================  ====================================================
Clock ``clk``              2,604 ps, 40 ps uncertainty
Input delay                781 ps maximum, 20 ps minimum, on every input but
                           ``clk``
Output delay               781 ps maximum, 20 ps minimum, on every output
Timing exception           ``rst_n`` not timed in synthesis, timed like the
                           other inputs in layout (``CSW_TIME_RESET=1``)
=========================  ====================================================

The reset net is not buffered before placement, so synthesis times data pins
only. The layout config sets ``CSW_TIME_RESET``, so every routed unit is
signed off with ``rst_n`` timed at both corners. There is no false path or
multicycle path. A unit built alone sees the same 30% input and output budget
on its ports, which is pessimistic where its neighbour drives the port from a
register.

Running it
----------

* ``make synth`` builds ``csw_hist_large`` and ``csw_hist_small`` whole.
* ``make synth SYNTH_UNITS="csw_bins csw_out" SYNTH_BUILDS=large`` builds each
  named unit alone, with the parameters the top level gives it in that build.
  The unit's sub-modules are found in ``rtl/`` by file name.
* ``make pnr`` lays out every run of ``PNR_RUNS``. A run is named
  ``<unit>.<build>`` (``csw_fetch.large``). By default these are the seven
  units in both builds and the runs of the CCL block (described in the CCL
  synthesis notes, and run alone by ``make pnr-ccl``), plus
  ``PNR_EXTRA_RUNS`` and minus
  ``PNR_EXCLUDED_RUNS``, which ``syn/layout/runs.mk`` sets together with
  the parameter sets of any reduced-size run. Each run synthesizes its unit
  alone, lays it out with the stock OpenROAD flow scripts, times it at both
  corners, checks the routing and proves the routed netlist equal to the RTL.
  The target prints one line a run and fails when any run failed or left no
  result.
* ``make pnr PNR_RUNS="csw_fetch.large csw_out.small"`` lays out only the
  named runs.
* ``PNR_JOBS`` runs go at once, by default half the cores and at most one per
  4 GB of free memory, and each run's flow gets ``PNR_CORES`` threads, by
  default the cores divided by ``PNR_JOBS``.

Reports go to ``build/synth/<build>/`` or ``build/synth/units/<unit>.<build>/``
(``timing.rpt`` with the 20 worst paths cell by cell, ``endpoints.rpt`` with
the 200 worst endpoints, ``estimate.rpt`` with the operators behind the
critical paths, ``area.rpt``). ``syn/summary.sh`` prints the worst slack, cell
and macro count and the five worst paths, and fails on a negative slack or a
missing report. Every slack is taken at the constrained period, with ideal
clocks and wire loads by fan-out, before any buffering by the layout, so a
net with a large fan-out looks slower than it will be after layout.

A layout run leaves ``build/pnr/<run>/`` with the flow's own folders,
``result`` (the line the summary prints), ``check.log`` (router DRC count,
unrouted nets, and setup and hold slack per corner, from
``syn/layout/check.sh``), ``signoff.log`` and ``equiv.log``. A missing
report or a figure that cannot be read fails the run.

Unit results
------------

Slack in ps at the slow corner. Every row comes from the unit synthesis that
``make pnr`` runs first (``make synth-<unit>.<build>``, the same step as
``make synth SYNTH_UNITS=<unit> SYNTH_BUILDS=<build>``) on commit
``84abbf8``, in the call that gave the layout tables below. The full large
csw_bins, which ``make pnr`` leaves out, comes from
``make pnr-csw_bins.large`` on the same commit. Only csw_fetch and
csw_private differ from the runs of commit ``9b7a6eb``, which gave 779.4 ps
and 6,933 cells (``csw_fetch.large``), 790.3 ps and 4,139 cells
(``csw_fetch.small``), 817.2 ps and 43,283 cells (``csw_private.large``)
and 848.7 ps and 33,341 cells (``csw_private.small``). The two csw_private
rows come from ``make pnr-csw_private.large`` and
``make pnr-csw_private.small``, run in one call of ``make pnr`` on commit
``af8a5f3``, which moved the lane's forwarding compares one stage
earlier. On commit ``48518f1`` they gave 800.4 ps and 43,542 cells (large)
and 805.8 ps and 33,487 cells (small), and on commit ``84abbf8`` 794.2 ps and
43,442 cells (large) and 827.0 ps and 34,012 cells (small).

===============================  ===========  =======  ======
Run                              Worst slack  Cells    Macros
===============================  ===========  =======  ======
``csw_regs.large``               876.4        24,014   0
``csw_regs.small``               845.3        24,448   0
``csw_fetch.large``              770.4        7,306    0
``csw_fetch.small``              777.3        4,201    0
``csw_index.large``              1,139.0      28,580   0
``csw_index.small``              1,193.8      10,923   0
``csw_private.large``            823.0        41,082   16
``csw_private.small``            858.6        33,251   0
``csw_conflict.large``           1,037.0      83,690   0
``csw_conflict.small``           1,140.6      17,611   0
``csw_bins.large``               1,218.1      28,526   64
``csw_bins.small``               1,244.3      13,235   16
``csw_bins.large_4_banks``       1,196.3      8,849    16
``csw_bins_bank.large_bank``     1,379.9      2,067    4
``csw_out.large``                633.9        41,345   0
``csw_out.small``                1,185.9      17,746   0
===============================  ===========  =======  ======

The three csw_bins rows come from commit ``557be14``, after the side bin
split, in a clean copy: ``csw_bins.large`` and ``csw_bins.small`` from
``make synth SYNTH_UNITS=csw_bins``, and ``csw_bins.large_4_banks`` from the
synthesis step of ``make pnr``. On commit ``84abbf8`` they gave 1,250.1 ps
and 25,833 cells, 1,314.6 ps and 12,985 cells, and 1,470.0 ps and 8,560
cells. The unit's worst paths now run from the ``side_weight`` port into
the carried weight registers of the split, under the 30% input budget.

Whole design
------------

On commit ``557be14``, which split the side bin add of csw_bins, both builds
meet 2,604 ps at the slow corner, before any buffering by the layout, but
the small build misses the aim of 150 ps. Each pair of rows comes from one
call of ``make synth`` in a clean copy of its commit. Commit ``1864964``,
the next one, changed only a document of the HDR block and gave the same
netlist figures.

=======  ======  ===========  ==============  =======  ======
Commit   Build   Worst slack  Total negative  Cells    Macros
=======  ======  ===========  ==============  =======  ======
557be14  large   1,054.0      0               233,659  80
557be14  small   64.4         0               111,941  16
1864964  large   1,054.0      0               233,659  80
1864964  small   64.4         0               111,941  16
=======  ======  ===========  ==============  =======  ======

No side bin path is left among the 200 worst endpoints of either build
(all above 223.3 ps in the small build). The large build's worst path still
starts at ``m_axi_awready`` and ends in the write response FIFO of csw_out,
now through 10 cells and with 202.5 ps more slack than on ``596330b``, so
csw_out was left as it is. The worst small path of each unit (from
``endpoints.rpt``):

============  ==========================  ===============================  ===========
Unit          From                        To                               Worst slack
============  ==========================  ===============================  ===========
csw_fetch     ``u_align.ptr_reg``         ``u_align.pixels_left_reg``      64.4
csw_private   a lane's ``half2_reg``      the lane's ``value3_reg``        174.7
csw_regs      ``u_check.pass_reg``        ``u_check.tiles_reg``            176.2
csw_bins      ``add_take_ram_reg``        ``add_take_limit_reg``           222.6
============  ==========================  ===============================  ===========

The small build's margin is now lost in csw_fetch, which has not changed
since the release. Its worst path runs through 24 cells, and about 1,130 ps
of its 2,489 ps arrival go into five nets of 25 to 79 loads that synthesis
left unbuffered, the first of them ``u_align.ptr_reg[2]`` itself with 76
loads. The same path kept 234.6 ps on ``af8a5f3`` and was not among the 200
worst endpoints on ``596330b``. The aim of 150 ps on two consecutive commits
is therefore still not met, with 64.4 ps after the split. The fan-out of
the align stage's pointer is the next path to look at.

On commit ``af8a5f3`` both builds meet 2,604 ps at the slow corner, before
any buffering by the layout. Both rows come from one call of ``make synth``.
On commit ``2804538``, which changed only documents,
``make synth SYNTH_BUILDS=small`` and ``make synth SYNTH_BUILDS=large`` gave
the same slack and cell counts, as synthesis gives the same netlist for the
same inputs.

======  ===========  ==============  =======  ======  ================
Build   Worst slack  Total negative  Cells    Macros  Measured by
======  ===========  ==============  =======  ======  ================
large   1,081.8      0               242,381  80      ``make synth``
small   222.8        0               111,333  16      ``make synth``
======  ===========  ==============  =======  ======  ================

The 80 macros of the large build are 64 for the shared bins and 16 for the
private bins. The worst large paths start at ``m_axi_awready`` and carry the
30% input budget of the SDC. The worst small paths are spread over four
units (from ``endpoints.rpt``):

============  ==========================  =================================  ===========
Unit          From                        To                                 Worst slack
============  ==========================  =================================  ===========
csw_bins      ``add_take_ram_reg``        ``add_take_limit_reg``             222.8
csw_fetch     ``u_align.ptr_reg``         ``u_align.pixels_left_reg``        234.6
csw_regs      ``u_check.pass_reg``        ``u_check.accumulator_reg``        245.8
csw_private   ``end_active_reg``          a lane's flop array read register  252.4
csw_private   a lane's ``half2_reg``      the lane's ``value3_reg``          275.8
============  ==========================  =================================  ===========

On commit ``48518f1`` the same call gave 1,000.8 ps (237,697 cells) and
70.3 ps (111,456 cells). The worst small path then was the private lane's add
stage (``word2_reg`` to ``value3_reg``, 40 cells): the forwarding compare,
the select of the stored value and the 24-bit add, which synthesis built
there as a chain of full adders. Commit ``af8a5f3`` makes the word compares
one stage earlier and registers the forwarding selects (see the csw_private
notes). That takes the compares and the priority select, about 690 ps of
the old path before its first full adder, out of the add stage. The lane's
ports behave cycle for cycle as before, as the equivalence proof in the
csw_private notes shows. The gate-level runs below have not been repeated
on that commit.

On commit ``596330b``, after the register unit's slave and queues moved to
``rtl/common``, one call of ``make synth`` gave 851.5 ps (245,653 cells) for
the large build and only 6.2 ps (111,331 cells) for the small one. No RTL of
csw_bins or csw_out changed. The worst small paths are now the side bin
accumulates of csw_bins (``side_weight_reg`` to a side bin's ``value_reg``,
a 49-bit add and clamp in one cycle), which synthesis built as a chain of
full adders, and the worst large path runs from ``m_axi_awready`` to the
write response FIFO of csw_out through nets of 70 and 91 loads that it left
unbuffered. The margin that ``af8a5f3`` gave the small build did not survive
an unrelated change, so the side bin accumulate needs the same split as the
bank accumulate before the small build has a margin that holds.
On commit ``2e3a09e``, the last before the split,
``make synth SYNTH_BUILDS=small`` gave the same 6.2 ps and 111,331 cells.

On commit ``84abbf8`` the small build missed the clock by 71.2 ps
(total -2,537.7 ps, 111,352 cells), which failed ``make synth``. 69 of its
73 failing endpoints were in the private lanes, where the new test for a sum
of exactly -2^22 followed that chain of full adders, and 4 were in the next
row address of csw_fetch (``u_align.ptr_reg`` to ``ar_next_row_reg``,
-31.9 ps). Commit ``48518f1`` makes the test on the add's operands, which
needs no carry chain. A Yosys equivalence of the lane before and after
(``equiv_simple`` and ``equiv_induct``) proved the two equal. On that
commit the fetch path is no longer among the 200 worst endpoints (all above
288 ps), which shows how much the whole-design result moves from one build
to the next. The private and fetch units have 770 ps of slack or more
when each unit is synthesized alone.

Earlier runs missed the clock in three places, each fixed in the RTL:

* the bank accumulate of csw_bins, a one-cycle loop of a select, a 49-bit add
  and the clamp (the clamp left the loop, and the add is split into three
  carry-select parts);
* the combine step of csw_out, 29x19 multiplies and 50-bit sums that
  synthesis built as ripple chains (products and sums are now kept in
  carry-save form with a split final add), and the next burst address after
  ``awready`` (now computed ahead);
* the admission loop of csw_conflict inside the whole design, whose result
  was the load enable of every earlier stage's wide registers (stage C now
  holds two beats, so the earlier stages advance on registered state).

Layout
------

The layout runs unit by unit, because both builds are far past 40,000 cells
(the large build has about 235,000, csw_conflict alone about 84,000 of them).
Each unit is synthesized alone with the parameters of its build, and the 30%
port budgets of the SDC stand in for its neighbours. One config
(``syn/layout/config.mk``) and the SDC above serve every unit. The flow times
the corners ``WC`` and ``BC``, keeps a 2 um halo around the register files,
and repairs hold to a 20 ps margin.

* Hold repair after the clock tree stopped at its default cap of 20% added
  buffers in every unit, with thousands of endpoints still under the margin.
  ``syn/layout/hold.tcl`` runs it again after the clock tree with a cap of
  60%, and the new buffers are legalized there. csw_bins skips it, for the
  reason given under Shared bins.
* The large csw_private holds one register file a lane, 16 in all. Placed
  by the macro placer, they left about 1,000 router violations on M4 at
  their pin edges, so they are placed by the csw_bins grid described below,
  the files of two neighbouring lanes facing each other across one channel.

A run passes when the router reports no DRC violation, every signal net is
routed, no setup or hold slack is negative at either corner, and the routed
netlist is proved equal to the RTL. Slack is in ps.

============  =====  ========  =======  ========  =======  =====  ========  ===========
Unit          Build  WC setup  WC hold  BC setup  BC hold  DRC    Unrouted  Equivalence
============  =====  ========  =======  ========  =======  =====  ========  ===========
csw_regs      large  573.93    77.53    792.44    17.22    0      0         proved
csw_regs      small  546.99    78.38    790.32    18.46    0      0         proved
csw_fetch     large  417.09    86.55    728.43    19.30    0      0         proved
csw_fetch     small  566.56    82.24    794.78    18.35    0      0         proved
csw_index     large  1,015.90  80.42    1,428.70  18.31    0      0         proved
csw_index     small  1,090.28  83.00    1,464.73  18.98    0      0         proved
csw_private   large  319.35    42.81    686.02    12.44    0      0         proved
csw_private   small  532.63    79.20    783.84    14.08    0      0         proved
csw_conflict  large  440.93    83.18    1,177.36  18.48    0      0         proved
csw_conflict  small  788.44    82.46    1,316.31  19.03    0      0         proved
csw_out       large  351.04    73.69    690.93    16.79    0      0         proved
csw_out       small  631.40    63.14    829.60    17.73    0      0         proved
============  =====  ========  =======  ========  =======  =====  ========  ===========

The two csw_regs rows come from ``make pnr PNR_RUNS="csw_regs.large
csw_regs.small"`` on commit ``1241bad``, which moved the AXI4-Lite slave, the
byte merge and the two queues of the register unit into shared modules of
``rtl/common``. Both passed. Before that change, on commit ``84abbf8``, they
gave 544.45, 76.78, 784.88 and 17.10 ps (large) and 538.60, 77.98, 774.99
and 16.84 ps (small), with 864.6 ps and 23,920 cells (large) and 850.2 ps
and 24,149 cells (small) in the unit's synthesis.

The two csw_private rows come from ``make pnr-csw_private.large`` and
``make pnr-csw_private.small`` on commit ``af8a5f3``, which moved the lane's
forwarding compares one stage earlier, run in one call of ``make pnr`` with
two runs at once and two cores each, and both passed. On commit ``48518f1``
they had passed with 257.67, 39.56, 647.09 and 12.93 ps (large) and 577.57,
76.87, 798.59 and 15.48 ps (small), and on commit ``84abbf8`` with 465.34,
39.16, 748.56 and 12.84 ps (large) and 543.83, 77.25, 789.71 and 16.60 ps
(small). Every other row here and the
first three rows of the shared bin table below come from one call of
``make pnr`` on commit ``84abbf8``, in a clean clone, with
its defaults of four runs at once and two cores each. The 15 runs took
2,790 s on eight cores shared with other jobs, and every one of them
passed. On commit ``9b7a6eb`` the same call took 955 s on a quiet machine.
The eleven runs of units whose RTL did not change or changed only in
comments (then csw_regs, csw_index, csw_conflict, csw_bins and csw_out) gave the
figures of commit ``9b7a6eb`` to the hundredth of a ps. On that commit the
four changed runs gave:

============  =====  ========  =======  ========  =======
Unit          Build  WC setup  WC hold  BC setup  BC hold
============  =====  ========  =======  ========  =======
csw_fetch     large  518.87    83.46    774.36    18.46
csw_fetch     small  611.73    84.71    817.57    19.16
csw_private   large  251.04    35.03    653.53    15.00
csw_private   small  652.39    74.86    836.99    14.39
============  =====  ========  =======  ========  =======

BC hold slack stays below the 20 ps repair margin in every unit, between
8.53 and 19.30 ps. It is positive everywhere. After the side bin split
(commit ``557be14``), the 4-bank csw_bins unit gave 5.81 ps, the least of
any run so far.

Before the large csw_private passed, its register files were placed in
four other ways:

* by the macro placer with the 2 um halo, about 1,300 violations on M4
  after nine router iterations, when the run was stopped;
* by the macro placer with a 6 um halo across the pin edges, about 1,000
  after six iterations, when the run was stopped;
* on the grid with the files of two lanes back to back (commit
  ``305889f``), 20 violations on M4 at their pin edges (spacing, end of line
  and shorts), after which extraction refused the layout;
* on the grid with the files facing in pairs (commit ``429c024``), before
  ``hold.tcl`` was added, no router violation and the routed netlist proved
  equal to the RTL, but BC hold slack of -9.13 ps on register to register
  paths through one inverter.

With the files facing in pairs and the second hold repair, the unit routes
clean and meets hold at both corners.

Shared bins
~~~~~~~~~~~

Each bank of csw_bins keeps its two bin sets in ``fakeregfile_128x64``
register files, two files a set at the large bank size of 256 bins and one
at the small size of 128. Every signal pin of the file lies on M4 along one
long edge, 0.024 um from the ends of the file's own M4 power rails.
``syn/layout/csw_bins_macros.tcl`` places the files in a grid of pairs with
a 3 um halo, every pin on an M4 track and every pin edge about 2 um from the
M5 stripes.

* Where a set has two files, they share their write data and address pins
  and face each other across one channel, so those nets cross it on M4.
  Each pin edge sits 0.006 um inside the nearest M5 track beyond it.
  Neighbouring pairs stand back to back.
* In the small build the two sets of a bank stand back to back with their
  pins outward, each pin halfway between two M5 tracks.

csw_bins skips the second hold repair of ``syn/layout/hold.tcl``. With it,
the 4-bank unit stopped at extraction with 19 router violations on M5 and
V4 (``make pnr`` on commit ``305889f``, and
``make pnr-csw_bins.large_4_banks`` again on commit ``5444cb6``). All of
them sat on the M5 track just outside a pin edge, at neighbouring write
data pins. Fifteen were on the tie-low nets of the unused
bits (``wdata_in[48]`` to ``wdata_in[63]``), and four on shared write data
nets. The tie cells stood where they stand without the second repair, so
the extra hold buffers changed the routes around the pins, not the pin
access itself. Without it, the 4-bank and small units meet hold at both
corners. The bank alone is a unit of its own (csw_bins_bank) and keeps the
second repair.

The full large unit does not route, so csw_bins is signed off at reduced
size, as the requirements allow past 40,000 cells. ``make pnr`` lays out the
bank alone at the large size (256 bins, 32-bit weights, 48-bit bins) and a
unit of 4 banks with the large build's bank size, lanes and bus width
(1,024 bins). It leaves out ``csw_bins.large``, with the reason given in
``syn/layout/runs.mk``, and ``make pnr-csw_bins.large`` still lays it out.

==============================  =====  ========  =======  ========  =======  =====  ========  ===========
Run                             Files  WC setup  WC hold  BC setup  BC hold  DRC    Unrouted  Equivalence
==============================  =====  ========  =======  ========  =======  =====  ========  ===========
``csw_bins_bank.large_bank``    4      1,059.33  80.60    1,427.81  18.67    0      0         proved
``csw_bins.large_4_banks``      16     1,122.98  44.26    1,482.45  5.81     0      0         proved
``csw_bins.small``              16     949.33    73.55    1,366.99  13.28    0      0         proved
``csw_bins.large``              64     --        --       --        --       1,924  --        not run
==============================  =====  ========  =======  ========  =======  =====  ========  ===========

Slack is in ps. The first row comes from ``make pnr`` on commit
``84abbf8``, as above. The next two come from
``make pnr PNR_RUNS="csw_bins.small csw_bins.large_4_banks"`` on commit
``557be14``, after the side bin split, in a clean copy with two runs at once
and two cores each, and both passed. On commit ``84abbf8`` they gave
1,121.70, 56.47, 1,477.56 and 8.53 ps (4 banks) and 996.15, 62.92, 1,407.56
and 9.67 ps (small). The full unit was measured by
``make pnr PNR_RUNS=csw_bins.large`` on commit ``557be14``, with 51 shorts
among its violations. On commit ``84abbf8`` it left 1,724 violations, 33 of
them shorts, the same count as on commits ``f779fdb`` and ``9b7a6eb``. It
stops before sign-off timing, because extraction refuses a layout with
shorts.

We looked for the cause at the smallest size first. The bank alone, placed
by the macro placer, routes clean, but the 4-bank unit shows the faults of
the full one. With the placement of commit
``224555b`` (pairs of one set back to back, every pin halfway between two M5
tracks), the 4-bank unit left 239 router violations and the full unit 2,436
(``make pnr-csw_bins.large_4_banks`` and ``make pnr-csw_bins.large``). Nearly
all sat within 0.1 um of a pin edge, on M4 and V4. The global route of the
full unit ended with 13 gcell edges over capacity, all on M6, so the faults
came from the way into the pins rather than from a lack of tracks. We found
two causes.

* At about half of the pin edges the router took the M5 track inside the
  macro, 0.024 um from the pin, and the M4 to its via shorted the file's
  power rail (330 shorts in the full unit). Which edges did so followed the
  phase of the nearest M5 stripes against the tracks. With the outer track
  nearer to every pin, no via lands inside the macro.
* The two files of a set faced away from each other, although they share
  their write data and address pins. Those nets, and the read data on its
  way to the set's row select, crossed the pair on M5 and M6 and came down
  at the pin edges, where the vias crowded the outer M5 track (V4 cut
  spacing and M5 end of line). Facing each other, the two files meet on the
  same M4 tracks.

With both changes the 4-bank unit routes clean and the full unit leaves
1,724 violations. These sit on the outer M5 track of the two files that
stand back to back between the two sets of a bank, where the bank's own
wires come down after crossing them. The global route of the full
unit now ends with one gcell edge over capacity. Stacking the two sets of a
bank in one column, so that the bank's wires stay in one channel, has not
been tried. The small build keeps its earlier placement, because its pairs
share no pins and left 33 violations when facing each other (commit
``6aa5e63``).

Gate-level
----------

``make gls`` synthesizes each build whole, as ``make synth`` does, into
``build/gls/<build>/``, and runs two simulations of that netlist in the
top-level testbench. The netlist runs on the ASAP7 RVT cell models and the
register file model of ``dv/macros``, in four states, with zero delays and no
timing checks. No state is set at start, so every flop and register file word
begins at X. The target fails when a run fails or leaves no result. It is
outside continuous integration.

* ``gls-<build>-mixed`` runs the ``mixed`` test, with the testbench's
  scoreboard and checks as in the RTL run. Its 20 jobs cover direct, tiled,
  private and spectral jobs in 8-bit and 16-bit pixels, and one bad
  descriptor.
* ``gls-<build>-x-start`` holds ``rst_n`` low for 16 rising edges and then
  runs the ``one-job`` test, one random histogram job whose completion record
  is read back and checked against the model. The specification needs only
  one edge that samples ``rst_n`` low. We hold it for 16, as the testbench
  does at the start of every test.

In the X-start run a monitor (``dv/gls/csw_gls_monitor.sv``, bound into the
testbench) looks at the control outputs at every falling clock edge:

* ``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_awvalid``, ``m_axi_wvalid``
  and ``m_axi_bready`` of the memory master;
* ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
  ``s_axil_arready`` and ``s_axil_rvalid`` of the register slave;
* ``irq``.

Once an edge has sampled ``rst_n`` low, every valid and ready output must be
0 for as long as ``rst_n`` stays low. From the cycle in which ``rst_n`` is
high again until the end of the test, no control output may be X or Z. The
run fails if a rule is broken or if no cycle after reset was checked. The
monitor also counts the control outputs that are X before the first clock
edge, as a sign that the run did start from X.

The bound checkers of ``dv/checkers`` are left out of both runs, because
they reach into signals of the RTL hierarchy that the flat netlist does not
have. The testbench's own checks at the ports still run, including its
cycle watchdog.

``make gls-equiv`` proves each whole synthesized netlist equal to its RTL
with the same equivalence check as the routed units, with a budget of one
hour a build (``GLS_EQUIV_SECONDS``). A run that gives no answer within the
budget fails. The check matches registers freely, not one to one, and
compares the register files at their pins.

Results
~~~~~~~

Both targets were run on commit ``48518f1``, after ``make synth``, with
``make -j4 gls`` and ``make -j2 gls-equiv``, in a clean clone. The netlists
had 237,697 cells and 80 register files (large) and 111,456 cells and 16
register files (small), and both meet the clock (see Whole design). The runs
on commits ``e130639``, ``cd81442`` and ``84abbf8`` gave the same cycle
counts.

=====  ============================  ======  ======  =============================
Build  Run                           Result  Cycles  Details
=====  ============================  ======  ======  =============================
large  ``gls-large-mixed``           pass    11,902  20 jobs, no error
large  ``gls-large-x-start``         pass    1,480   1,465 cycles after reset
small  ``gls-small-mixed``           pass    16,473  20 jobs, no error
small  ``gls-small-x-start``         pass    2,222   2,207 cycles after reset
=====  ============================  ======  ======  =============================

In both X-start runs 3 of the 11 control outputs were X before the first
clock edge, and every control output was known after the first edge that
sampled ``rst_n`` low. No valid or ready output was high in the 15 checked
reset cycles.

=====  =======================  ==========  =======
Build  Equivalence              Time        Budget
=====  =======================  ==========  =======
large  proved equal to the RTL  193 s       3,600 s
small  proved equal to the RTL  65 s        3,600 s
=====  =======================  ==========  =======

On commit ``84abbf8`` the same checks passed in 528 s and 299 s, with other
jobs on the machine at a load average of about 30, and on commit
``cd81442`` in 219 s and 75 s.

Any other top-level test runs on the netlist in the same way, with
``make gls-<build>-<test> GLS_TEST=<test>``. On commit ``e130639`` the
``registers``, ``bad-descriptors``, ``read-error``, ``write-error`` and the
six ``reset`` tests passed in this way on both builds. They are not part of
``make gls``.

The gate-level runs use zero delays, so they check function and reset
behaviour, not timing. Each build runs one seed.
