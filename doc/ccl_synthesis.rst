Coswig-CCL synthesis and timing
===============================

We synthesize the CCL block for ASAP7 with the RVT cells at the slow corner
(SS libraries) and time it at 384 MHz, a period of 2,604 ps, with the same
tool script as Coswig-HIST. The clock is never relaxed to make a path fit.

Constraints
-----------

The block has its own SDC (``syn/csw_ccl.sdc``), which serves synthesis,
layout and gate-level runs, for the whole block and for every unit alone.
Its values are those of Coswig-HIST.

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

Macros
------

Arrays of more than 4,096 bits sit behind the RAM wrappers. The whole block
holds 98 macros.

=====================  ===================================  ======================  ======
Array                  Words x bits                         Macro                   Count
=====================  ===================================  ======================  ======
statistics records     1,024 x 329                          ``fakeregfile_128x64``  48
run buffer             2 banks of 2,048 x 34                ``fakeram7_2048x39``    2
open-class stack       1,024 x 21                           ``fakeregfile_128x64``  8
parent table           1,024 x 10                           ``fakeregfile_128x64``  8
last-run index         1,024 x 22 (both row parities)       ``fakeregfile_128x64``  8
merge log              2 banks of 1,024 x 20                ``fakeregfile_128x64``  16
free labels            1,024 x 10                           ``fakeregfile_128x64``  8
=====================  ===================================  ======================  ======

The run buffer banks use the one-port macro, because one bank is written
while the other is read. The last-run index keeps both row parities in one
register file with a write mask.

Whole block
-----------

``make synth-ccl`` on commit ``596330b``, the RTL of the release, meets
2,604 ps at the slow corner.

=======  ===========  ==============  =======  ======
Top      Worst slack  Total negative  Cells    Macros
=======  ===========  ==============  =======  ======
csw_ccl  +470.5 ps    0               81,518   98
=======  ===========  ==============  =======  ======

The worst paths run from the walk's chain root register into its command
queue, 14 cells. On commit ``db1fe49``, before the register unit's move to
``rtl/common`` and the removal of the walk's wait for its stack top, the
block gave +493.6 ps with 79,497 cells, and its worst paths ran from the statistics unit's stage-2 label to its stage-3
label through the read address, which drives all 48 record macros. An
earlier version loaded the RAM addresses under an enable, and its worst path
(the address register through its own enable multiplexer) left +272.4 ps on
commit ``e2c4e84``.

With ``syn/csw_ccl.sdc`` in place of the HIST SDC, whose values it shares,
the whole-block syntheses of ``make pnr`` and ``make gls`` (commit
``070d3bd`` and later) and the unit syntheses of csw_ccl_walk, csw_ccl_labels
and csw_ccl_stats (commit ``1a5a8ef``) gave the same slack and cell counts.

Units
-----

``make synth SYNTH_UNITS="csw_ccl_regs csw_ccl_runs csw_ccl_walk csw_ccl_labels
csw_ccl_stats csw_ccl_out" SYNTH_BUILDS=ccl`` on commit ``db1fe49``, each
unit alone with the shipped parameters:

===============  ===========  =======  ======  ===============================================
Unit             Worst slack  Cells    Macros  Worst path
===============  ===========  =======  ======  ===============================================
csw_ccl_regs     +917.5 ps    10,885   0       ``fetch_job_ready`` port to ``job_push`` port
csw_ccl_runs     +1,151.0 ps  19,299   0       ``job_width`` port into the context FIFO
csw_ccl_walk     +807.2 ps    8,572    10      ``alloc_valid`` port to ``free_valid`` port
csw_ccl_labels   +1,311.4 ps  2,156    40      ``free_label`` port to the free-label head
csw_ccl_stats    +510.9 ps    24,624   48      stage-2 label to stage-3 label (address fanout)
csw_ccl_out      +1,146.7 ps  12,850   0       ``job_push`` port into the context FIFO
===============  ===========  =======  ======  ===============================================

The worst paths of a unit alone mostly start or end at a port, because each
port carries 30% of the period as budget. The walk's step loop (the current
run's end compare, the step decision and the stack) and the label unit's
replay loop have more slack than these port paths.

Layout
------

``make pnr`` lays out each CCL unit alone in the build named ``ccl``
(``csw_ccl_walk.ccl``) and the whole block (``csw_ccl.ccl``), from the one
layout config and the SDC above, by the same stock flow as the Coswig-HIST
units. ``make pnr-ccl`` runs these seven runs alone. csw_fetch has the same
parameters in the CCL block as in the large HIST build, so
``csw_fetch.large`` stands for both and is not run again.

A run passes when the router reports no DRC violation, every signal net is
routed, no setup or hold slack is negative at the WC and BC corners, and the
routed netlist is proved equal to the RTL. The flow repairs hold to a 20 ps
margin, as for Coswig-HIST, and ``syn/layout/hold.tcl`` runs a second hold
repair after the clock tree.

* The walk and the whole block hold the two ``fakeram7_2048x39`` run buffer
  banks, so their layouts read its LEF and Liberty view as well.
* ``syn/layout/csw_ccl_macros.tcl`` places the macros of the walk, the label
  unit, the statistics unit and the whole block. The two run buffer banks
  share their address and write data, so they face each other across a
  channel of two stripes at the left edge of the core. The register files
  take the grid of csw_bins to their right, two rows of one column in a
  pair, because they share every input pin. The pairs face each other
  across a channel of at most two stripes, every pin on an M4 track and
  about 2 um from the M5 stripes, except in the walk, where they stand back
  to back with every pin halfway between two M5 tracks.
* The walk's core runs at 25% utilization, because it must be taller than
  the 166.6 um RAM, and so does the statistics unit's.
* In the statistics unit and the whole block, a V4 obstruction covers every
  register file pin edge, from 0.024 um inside it to 0.03 um beyond it. The
  router then leaves each pin on M4 and drops its via further out, off the
  first M5 track, where the vias of neighbouring pins clashed.

Results
~~~~~~~

Slack is in ps, area in um2 (cells and macros, fill cells left out, against
the core area), and every routed netlist that reached the end of the flow was
proved equal to its RTL. Each row comes from ``make pnr`` with ``PNR_RUNS``
set to the run, on the commit named, and gives the wall time of the run from its
synthesis to its result line. The machine was shared with other jobs at
a load average of 40 to 50 on eight cores, so every time is several times
that of a quiet machine. The runs on commit ``2cd3887`` and later saw a load
average of about 10 to 20.

============================  ========  =======  ========  =======  ===  ========  ======  =======  =====  ===========  ===========  ========
Run                           WC setup  WC hold  BC setup  BC hold  DRC  Unrouted  Area    Core     Util   Equivalence  Commit       Time (s)
============================  ========  =======  ========  =======  ===  ========  ======  =======  =====  ===========  ===========  ========
csw_ccl_regs.ccl              843.76    66.18    924.35    18.25    0    0         2,229   4,210    52.9%  proved       ``44767b9``  127
csw_ccl_runs.ccl              448.94    81.50    743.71    17.94    0    0         3,636   7,069    51.4%  proved       ``1a5a8ef``  224
csw_ccl_out.ccl               596.01    63.10    813.21    17.40    0    0         2,910   5,100    57.1%  proved       ``1a5a8ef``  230
csw_ccl_labels.ccl            268.87    73.56    668.49    14.27    0    0         12,303  28,778   42.8%  proved       ``070d3bd``  815
csw_ccl_walk.ccl              320.08    42.28    690.49    12.47    0    0         11,378  41,127   27.7%  proved       ``0038d82``  208
csw_ccl_stats.ccl             681.69    75.07    1,256.17  12.50    0    0         18,882  68,634   27.5%  proved       ``f60a8ea``  339
csw_ccl.ccl                   79.76     60.87    568.26    11.14    0    0         52,600  115,057  45.7%  proved       ``f60a8ea``  849
csw_ccl_stats.ccl_512_labels  933.01    69.80    1,374.45  15.80    0    0         11,703  41,258   28.4%  proved       ``a8b44e7``  279
csw_ccl_stats.ccl_256_labels  989.77    70.39    1,394.62  13.26    0    0         8,043   27,680   29.1%  proved       ``a8b44e7``  241
============================  ========  =======  ========  =======  ===  ========  ======  =======  =====  ===========  ===========  ========

The runs and output units were laid out before ``syn/layout/check.sh``
gave the area, and their area figures come from that script run afterwards
on the same run folders. Laid out again on commit ``44767b9``, both gave the
figures of their rows exactly. The register unit's row comes from that
commit, after its AXI4-Lite slave and queues moved into common modules. On
commit ``1a5a8ef`` it had 567.91 ps of WC setup slack and 17.80 ps of BC
hold slack in 2,180 um2. The later changes of the macro placement do not
touch these units or the label unit, whose arrays are one register file
wide and already had channels of two stripes. The worst WC setup paths of
the units start or end at a port, with its 30% budget (``row_end_parity``
into the label unit's release count, for example). BC hold stays under the
20 ps repair margin but positive, as in the HIST units.

The walk's worst WC setup path runs from the ``alloc_label`` input to the
``lastrun_wr_label`` output, a path through the unit from port to port. On
commit ``f3da632``, before the step stopped waiting for the stack top, it
ran from ``rst_n`` to the ``parent_rd_en`` output, which the first hold
repair lengthens with buffers on ``rst_n``, and had 156.51 ps of WC setup
slack and 15.85 ps of BC hold slack. The label unit, laid out again on
commit ``0038d82``, gave the figures of its row exactly.

The walk passed on its fourth placement. Its eight stack register files
first faced each other in pairs, as the label unit's do, and the router
stopped at 53 violations on V4 and M5 (``make pnr`` on commit
``070d3bd``). All of them sat on the M5 track just outside a pin edge, at
the pins beside the register file's own M4 power rails (``wdata_in[4]``,
``wdata_in[12]``, ``wmask_in[31]`` and their neighbours), on tie-low and
buffer nets. Without the second hold repair it left 50 (commit
``113a08f``), and with channels of two stripes in place of eight again 50
(commit ``fb44396``), so neither was kept. Back to back, with every pin
halfway between two M5 tracks as in the small csw_bins, it routed clean.

The statistics unit and the whole block first paired their register files
by columns of one row, with channels of three stripes (commit ``070d3bd``).
The statistics unit was stopped after three rounds of the router with 5,886
violations, 5,587 of them within 0.3 um of a pin edge. The whole block
(``make pnr PNR_RUNS=csw_ccl.ccl``, 3,556 s) ended its detailed route
after four rounds with 4,088 violations and unrouted nets, so it stopped
before sign-off. The files of one row share only their addresses, while
the write data of one column goes to all eight rows, so every write data
net came down to its pins on M5. Commit ``6888988`` pairs two rows of one
column, which share every input pin, and keeps the channels to two stripes.
On that commit the statistics unit (``make pnr PNR_RUNS=csw_ccl_stats.ccl``,
about 420 s) stopped with 1,434 violations and the whole block (about 930 s
from its placement, on the netlist of the first run) with 3,025 and
unrouted nets, again at the pin edges, and both stopped before sign-off.
Back to back, as in the walk, the statistics unit left 2,151 violations
(commit ``b4317c5``), and back to back at 25% utilization 1,781 (commit
``8b422f5``), so it faces again. The whole block back to back left 4,470
(commit ``b4317c5``, about 720 s from its placement), so it faces as well.

Facing again at 25% utilization, the statistics unit left 1,240 violations
(commit ``31c9d76``, about 360 s), its best figure without the obstruction
described below. None of these placements routed the statistics unit or
the whole block. The violations of the statistics unit sat on the first M5
track outside a pin edge, 0.006 um beyond it: V4 cut spacing between the
vias of two neighbouring pins, or of a pin and the wire on the next M4
track, and M5 end-of-line faults between their landing pads. Unlike the
label unit, whose arrays use at most 22 of the 64 bits of a register file,
the records use nearly every data pin, so these pins have no free
neighbour.

We then laid the statistics unit out at reduced sizes, as csw_bins is
signed off in Coswig-HIST (``syn/layout/runs.mk``). With 512 labels
(``csw_ccl_stats.ccl_512_labels``, 24 register files on a grid of four
columns by three rows of pairs) the router left 55 violations, all of the
same kind at the pin edges (commit ``2cd3887``, 246 s). With 256 labels
(``csw_ccl_stats.ccl_256_labels``, 12 register files) it routed clean and
the run passed (the table below). At full size, routing up to M9 in place
of M7 (``MAX_ROUTING_LAYER=M9`` given to ``make pnr``) left 1,101
violations, most of them the same V4 cut spacing, plus new minimum step
faults on M8, so it was not kept.

The V4 obstruction along the pin edges routed the full statistics unit
clean with the same placement (commit ``f60a8ea``), and the whole block as
well (849 s from a new synthesis, because the register RTL had changed
since its last netlist). ``make pnr`` therefore lays out both at full size,
and both pass. With the obstruction, 512 and 256 labels pass too (the
table above). The reduced sizes stay defined, for ``make
pnr-csw_ccl_stats.ccl_512_labels`` and ``make
pnr-csw_ccl_stats.ccl_256_labels``, but ``make pnr`` leaves them out.

==============================  ========  =======  ========  =======  ===  ======  ======  =====  ===========  ===========  ========
Run                             WC setup  WC hold  BC setup  BC hold  DRC  Area    Core    Util   Equivalence  Commit       Time (s)
==============================  ========  =======  ========  =======  ===  ======  ======  =====  ===========  ===========  ========
csw_ccl_stats.ccl_256_labels    989.60    70.95    1,394.69  14.10    0    8,043   27,680  29.1%  proved       ``2cd3887``  279
==============================  ========  =======  ========  =======  ===  ======  ======  =====  ===========  ===========  ========

The statistics unit's worst WC setup path runs from ``rst_n`` into its
accumulator, and its worst BC hold path from the stage-2 label into a
record register file. The whole block's worst WC setup path is the
``rst_n`` to ``m_axi_rready`` path of the open items below, and its worst
BC hold path lies in the walk's look-up (``lastrun1_span_reg`` to
``lastrun2_span_reg``).

Gate level
----------

``make gls`` synthesizes ``csw_ccl`` whole, as ``make synth-ccl`` does, into
``build/gls/ccl/``, and runs five top-level tests on that netlist in the CCL
testbench, each with its own seed from ``make test``. The netlist runs on
the ASAP7 RVT cell models and the macro models of ``dv/macros``, in four
states, with zero delays and no timing checks. Each test runs twice:

* ``gls-ccl-<test>-zero`` starts every flop of the netlist at 0;
* ``gls-ccl-<test>-random`` starts every flop at a random value drawn from
  the test's seed.

Both use the simulator's start value for the cells' sequential tables. The
words of the macro models are not set and start at X in every run. The
two-state random start of the RTL tests (``sim_random_init``) runs the
netlist at a small fraction of the four-state speed: its ``smoke`` run, which
takes seconds in four states, had not finished after 9 minutes.

``gls-ccl-x-start`` starts the netlist from X and runs ``smoke`` with the
monitor of the HIST X-start runs (``dv/gls/csw_gls_monitor.sv``) bound into
the CCL testbench. The CCL block has the same control outputs, so the
monitor applies unchanged. The bound checkers of ``dv/ccl/checkers`` are left
out of every gate-level run, because they reach into the RTL hierarchy. The
testbench's own checks and scoreboard still run, including its cycle
watchdog. ``GLS_BLOCKS=hist`` or ``GLS_BLOCKS=ccl`` limits ``make gls`` and
``make gls-equiv`` to one block, and both run the HIST builds and the CCL
block by default.

Results
~~~~~~~

``make -j2 gls GLS_BLOCKS=ccl`` on commit ``596330b``, the RTL of the
release, passed all 11 runs in 745 s of wall time, on a netlist that it
synthesized itself. Before that, on commit ``2a827f2``, it passed all 11
runs in 1,071 s. It ran on a netlist that ``make pnr`` had synthesized
from the same RTL with the same parameters and SDC, which is byte for byte
the netlist that the target's own synthesis wrote. The zero and random
starts give the same cycle counts, because reset sets all control state
before the first job, and the counts of ``smoke``, ``random`` and ``errors``
equal those of the RTL tests with the same seeds (``make test-ccl-<test>``).

==================  ====  ====  ===========  =======  =======  ===========
Test                Seed  Jobs  Blobs found  Written  Cycles   Zero/random
==================  ====  ====  ===========  =======  =======  ===========
``smoke``           102   3     14           14       1,602    pass/pass
``random``          103   40    788          662      28,322   pass/pass
``errors``          117   27    286          245      21,146   pass/pass
``reset``           114   45    2,193        2,104    34,670   pass/pass
``label-overflow``  112   24    23,826       23,650   140,802  pass/pass
==================  ====  ====  ===========  =======  =======  ===========

In ``gls-ccl-x-start`` (``smoke``, pass, 1,602 cycles) 3 of the 11 control
outputs were X before the first clock edge, every control output was known
after the first edge that sampled ``rst_n`` low, and no valid or ready output
was high in the 15 checked reset cycles. 1,587 cycles after reset were
checked. The HIST gate-level runs were not repeated. The monitor now imports
the register package that both testbenches share in place of the HIST
testbench package, and an RTL run of the large build's ``one-job`` test with
it bound gave the 1,465 checked cycles of the HIST X-start run.

Equivalence
-----------

``make gls-equiv`` also proves the synthesized ``csw_ccl`` equal to its RTL
(``make gls-equiv-ccl`` alone), with the check of the HIST builds, a budget
of one hour and the two macro libraries compared at their pins.

``make gls-equiv GLS_BLOCKS=ccl`` on commit ``596330b`` proved the netlist
of 81,518 cells and 98 macros equal to the RTL in 90 s of its 3,600 s
budget. On commit ``0226a4a`` it proved the netlist of 79,497 cells equal in
141 s of its budget, whole, with registers matched freely and the macros compared
at their pins. An earlier run on the same netlist took 297 s.

Open items
----------

* ``rst_n`` reaches ``m_axi_rready`` through logic alone, because the run
  unit gates its ``grp_ready`` with ``rst_n`` and the fetch unit's
  ``m_axi_rready`` follows ``grp_ready``. The first hold repair puts a chain
  of buffers on ``rst_n``, which also lies on this path, and in the first
  whole-block run the path had 11.57 ps of WC setup slack after the clock
  tree. The walk's worst path (``rst_n`` to ``parent_rd_en``) is of the
  same kind. In the second whole-block run the worst WC setup path after
  the clock tree ran from ``rst_n`` into the fetch unit's
  ``ar_beat_reg``, with 0.36 ps of slack. In the routed whole block (commit
  ``f60a8ea``) ``rst_n`` to ``m_axi_rready`` is the worst WC setup path,
  with 79.76 ps of slack.
* The statistics record address was not critical in any layout. The
  routed statistics unit has 681.69 ps of WC setup slack, so its RTL is
  unchanged.
* The gate-level runs set the cells' flops and leave the words of the macro
  models at X, so no random macro contents were tried. Every run passed with
  the words at X.
* Neither the HIST layouts nor the HIST gate-level runs were repeated. The
  register file grid script takes new optional settings that only the CCL
  placement sets. Without them it places the 40 register files of the label
  unit exactly as the script of commit ``1a5a8ef`` does.
