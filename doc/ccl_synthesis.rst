Coswig-CCL synthesis and timing
===============================

We synthesize the CCL block for ASAP7 with the RVT cells at the slow corner
(SS libraries) and time it at 384 MHz, a period of 2,604 ps, with the same
tool script and the same SDC as Coswig-HIST (``syn/csw_hist.sdc``: 40 ps of
clock uncertainty, 781 ps of input and output delay on every port but the
clock, ``rst_n`` untimed before placement). The clock is never relaxed to
make a path fit.

Macros
------

Arrays of more than 4,096 bits sit behind the RAM wrappers. The whole block
holds 98 macros.

=====================  ===================================  =====================  ======
Array                  Words x bits                         Macro                  Count
=====================  ===================================  =====================  ======
statistics records     1,024 x 329                          ``fakeregfile_128x64``  48
run buffer             2 banks of 2,048 x 34                ``fakeram7_2048x39``    2
open-class stack       1,024 x 21                           ``fakeregfile_128x64``  8
parent table           1,024 x 10                           ``fakeregfile_128x64``  8
last-run index         1,024 x 22 (both row parities)       ``fakeregfile_128x64``  8
merge log              2 banks of 1,024 x 20                ``fakeregfile_128x64``  16
free labels            1,024 x 10                           ``fakeregfile_128x64``  8
=====================  ===================================  =====================  ======

The run buffer banks use the one-port macro, because one bank is written
while the other is read. The last-run index keeps both row parities in one
register file with a write mask.

Whole block
-----------

``make synth-ccl`` on commit ``db1fe49`` meets 2,604 ps at the slow corner.

=======  ===========  ==============  =======  ======
Top      Worst slack  Total negative  Cells    Macros
=======  ===========  ==============  =======  ======
csw_ccl  +493.6 ps    0               79,497   98
=======  ===========  ==============  =======  ======

The worst paths run from the statistics unit's stage-2 label to its stage-3
label through the read address, which drives all 48 record macros. An
earlier version loaded the RAM addresses under an enable, and its worst path
(the address register through its own enable multiplexer) left +272.4 ps on
commit ``e2c4e84``.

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

Not run
-------

The CCL block has not been laid out. Its macro placement, the statistics
address fanout after buffering, and the hold and setup figures at both
corners are open until then.
