Coswig-HDR synthesis and timing
===============================

We synthesize the HDR block for ASAP7 with the RVT cells at the slow corner
(SS libraries) and time it at 384 MHz, a period of 2,604 ps, with the same
tool script as the other two blocks. The clock is never relaxed to make a
path fit. The block has not been laid out yet, so every figure here is
before placement.

Constraints
-----------

The block has its own SDC (``syn/csw_hdr.sdc``), with the values of the
other two blocks.

=========================  ====================================================
Item                       Value
=========================  ====================================================
Clock ``clk``              2,604 ps, 40 ps uncertainty
Input delay                781 ps maximum, 20 ps minimum, on every input but
                           ``clk``
Output delay               781 ps maximum, 20 ps minimum, on every output
Timing exception           ``rst_n`` not timed in synthesis
=========================  ====================================================

Macros
------

Arrays of more than 4,096 bits sit behind the RAM wrapper on
``fakeregfile_128x64`` macros. The whole block holds 68.

=====================  ===================================  ======
Array                  Words x bits                         Count
=====================  ===================================  ======
landing ring           8 banks of 64 x 256                  32
q rows                 2 x 512 x 64                         8
centre row             512 x 416                            28
=====================  ===================================  ======

A landing bank uses half the depth of its four macros, because the ring
needs 8 slots of 8 beats a bank.

Whole block
-----------

``make synth-hdr`` synthesizes ``csw_hdr`` whole at its shipped parameters.

On commit ``153eb7b`` it meets 2,604 ps at the slow corner.

========  ===========  ==============  =======  ======
Top       Worst slack  Total negative  Cells    Macros
========  ===========  ==============  =======  ======
csw_hdr   +299.2 ps    0               219,426  68
========  ===========  ==============  =======  ======

The worst paths run from the merge's registered ghost shift of pair 0 and 2
into the pair thresholds (``threshold_reg``), 33 cells deep, at +299.2 to
+318.6 ps. The same figure came from commit ``9bd35c9``, whose RTL is the
same.

The first runs missed the clock, and each failing path was fixed in the RTL:

=========  ===========  ==============  =======  ==============================================
Commit     Worst slack  Total negative  Cells    Worst paths and the change that followed
=========  ===========  ==============  =======  ==============================================
a345d57    -221.4 ps    -18,418.7 ps    194,933  the merge's 16 x 20 gain multiply, built as a
                                                 ripple chain; the merge's multiplies now end
                                                 their stage in carry-save form and the
                                                 parameter selects are registered a stage
                                                 ahead (f78ab68)
94a91df    -90.5 ps     -466.6 ps       217,959  the denoise blend's 25 x 9 multiply and the
                                                 output unit's row base add behind its context
                                                 FIFO; the blend takes the same carry-save
                                                 multiplier and the output unit holds the
                                                 current job in registers (9862548, 28ce1b5)
d64ffee    -47.7 ps     -147.5 ps       215,830  the fetch unit's slot free and landed checks
                                                 after its pacing change; the slice shapes, the
                                                 slot free and the free count are registered
                                                 and the landed check is an AND-OR tree over
                                                 slot masks (0f4b534, cd292f9)
cd292f9    +201.6 ps    0               219,514  the merge's pair thresholds, with the fetch
                                                 out of the 200 worst endpoints
803b0b5    +156.7 ps    0               --       an input path from ``m_axi_arready`` into
                                                 the fetch issue's row address, on RTL whose
                                                 changes from ``cd292f9`` (reset, dead code,
                                                 comments) do not touch that logic
=========  ===========  ==============  =======  ==============================================

Each row has 68 macros. The paths move between runs by 100 ps and more with
no change to the unit that holds them: the merge's worst path had 319.1 ps
on ``0f4b534`` and 201.6 ps on ``cd292f9``, whose merge RTL is the same.

Units alone
-----------

``make synth SYNTH_UNITS=<unit> SYNTH_BUILDS=hdr`` builds one unit with the
block's parameters, its ports under the same budgets as the block's.

===============  ========  ===========  =======  ======
Unit             Commit    Worst slack  Cells    Macros
===============  ========  ===========  =======  ======
csw_hdr_regs     fa3d960   +886 ps      30,334   0
csw_hdr_fetch    cd292f9   +700 ps      33,042   32
csw_hdr_merge    f78ab68   +105 ps      111,991  0
csw_hdr_tnr      4c475dc   +1,017 ps    33,829   36
csw_hdr_out      28ce1b5   +1,155 ps    23,538   0
===============  ========  ===========  =======  ======

The merge alone has its least slack on paths from its ``grp_set`` and
``param_sets`` inputs, which carry 30% of the period as input delay; inside
the block the same paths start at registers. The merge holds most of the
block's cells: 80 multipliers in carry-save form (per lane four gains,
three knees and three blends) and about 17,000 registers.

Not run
-------

* No layout of the block or its units, so no figure after placement, no
  hold figure and no equivalence of a routed netlist.
* No equivalence of a synthesized netlist with the RTL. The denoise unit's
  netlist gave no answer within 900 s in two tries, and SAT proofs of the
  merge's carry-save multipliers against a plain product gave none within
  15 minutes (see the unit notes).
* No gate-level simulation.
