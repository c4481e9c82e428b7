Coswig-HIST synthesis and timing
================================

We synthesize for ASAP7 with the RVT cells at the slow corner (SS libraries)
and time at 384 MHz, a period of 2,604 ps. The shared bins use the
``fakeregfile_128x64`` register file of the ASAP7 platform. The clock is never
relaxed to make a path fit. A path that fails is fixed in the RTL, mostly by
adding a pipeline stage.

Constraints
-----------

One SDC (``syn/csw_hist.sdc``) serves synthesis and layout, for the whole
block and for every unit alone.

=========================  ====================================================
Item                       Value
=========================  ====================================================
Clock ``clk``              2,604 ps, 40 ps uncertainty
Input delay                781 ps maximum, 20 ps minimum, on every input
Output delay               781 ps maximum, 20 ps minimum, on every output
``rst_n``                  not timed in synthesis, timed like the other inputs
                           in layout (``CSW_TIME_RESET=1``)
=========================  ====================================================

The reset net is not buffered before placement, so synthesis times data pins
only. A unit built alone sees the same 30% input and output budget on its
ports, which is pessimistic where its neighbour drives the port from a
register.

Running it
----------

* ``make synth`` builds ``csw_hist_large`` and ``csw_hist_small`` whole.
* ``make synth SYNTH_UNITS="csw_bins csw_out" SYNTH_BUILDS=large`` builds each
  named unit alone, with the parameters the top level gives it in that build.
  The unit's sub-modules are found in ``rtl/`` by file name.
* ``make pnr PNR_UNITS=csw_fetch PNR_BUILD=large`` synthesizes a unit, lays it
  out with the stock OpenROAD flow scripts, times it at both corners, checks
  the routing and proves the routed netlist equal to the RTL.

Reports go to ``build/synth/<build>/`` or ``build/synth/units/<unit>.<build>/``
(``timing.rpt`` with the 20 worst paths cell by cell, ``endpoints.rpt`` with
the 200 worst endpoints, ``estimate.rpt`` with the operators behind the
critical paths, ``area.rpt``). ``syn/summary.sh`` prints the worst slack, cell
and macro count and the five worst paths, and fails on a negative slack or a
missing report. Every slack is taken at the constrained period, with ideal
clocks and wire loads by fan-out, before any buffering by the layout, so a
net with a large fan-out looks slower than it will be after layout.

Unit results
------------

Measured on the RTL as of commit ``8181e19``, and csw_regs as of ``b69a28c``. Slack in ps at the slow corner.

===============  =====  ===========  =======  ======  =================================================
Unit             Build  Worst slack  Cells    Macros  Measured by
===============  =====  ===========  =======  ======  =================================================
csw_regs         large  835.7        23,871   0       ``make synth SYNTH_UNITS=csw_regs SYNTH_BUILDS=large``
csw_regs         small  851.5        24,372   0       ``make synth SYNTH_UNITS=csw_regs SYNTH_BUILDS=small``
csw_fetch        large  775.7        7,121    0       ``make synth SYNTH_UNITS=csw_fetch SYNTH_BUILDS=large``
csw_fetch        small  833.4        4,049    0       ``make synth SYNTH_UNITS=csw_fetch SYNTH_BUILDS=small``
csw_index        large  1,139.0      28,580   0       ``make synth SYNTH_UNITS=csw_index SYNTH_BUILDS=large``
csw_index        small  1,193.8      10,923   0       ``make synth SYNTH_UNITS=csw_index SYNTH_BUILDS=small``
csw_private      large  817.2        43,283   16      ``make synth SYNTH_UNITS=csw_private SYNTH_BUILDS=large``
csw_private      small  848.7        33,341   0       ``make synth SYNTH_UNITS=csw_private SYNTH_BUILDS=small``
csw_conflict     large  1,044.2      78,316   0       ``make synth SYNTH_UNITS=csw_conflict SYNTH_BUILDS=large``
csw_conflict     small  1,150.8      16,661   0       ``make synth SYNTH_UNITS=csw_conflict SYNTH_BUILDS=small``
csw_bins         large  1,247.6      24,780   64      ``make synth SYNTH_UNITS=csw_bins SYNTH_BUILDS=large``
csw_bins         small  1,322.8      12,506   16      ``make synth SYNTH_UNITS=csw_bins SYNTH_BUILDS=small``
csw_out          large  -85.6        35,326   0       ``make synth SYNTH_UNITS=csw_out SYNTH_BUILDS=large``
csw_out          small  1,170.8      16,427   0       ``make synth SYNTH_UNITS=csw_out SYNTH_BUILDS=small``
===============  =====  ===========  =======  ======  =================================================

Failing paths
-------------

csw_out (large)
  24 endpoints fail, all in the combine step. The worst is the high partial
  product of the 29x19 multiply (``u_combine.y_reg`` to
  ``u_combine.cosine_high_reg`` and ``sine_high_reg``, 14x19 bits, -85.6 ps).
  Each ``y_reg`` bit drives 29 loads with a 336 ps slew before buffering.
  Next is the sum of the two half sums (``real_low_reg`` and ``imag_low_reg``
  to ``real_low_sum_reg`` and ``imag_low_sum_reg``, 50 bits, -30 ps), which
  synthesis built as a ripple chain. The multiply should be split into three
  partial products, or its partial products kept in carry-save form into the
  next stage, and the 50-bit sum should be split over two stages with a
  registered carry. The small build, with one word per beat, passes, and
  the large unit closes in layout (see below), so these paths have little
  margin rather than a fault.

Whole design
------------

Both builds synthesize whole (RTL as of commit ``b69a28c``), and both miss
the clock in synthesis. Slack is in ps at the slow corner, before any
buffering by the layout.

======  ===========  ==============  =======  ======  =================================
Build   Worst slack  Total negative  Cells    Macros  Measured by
======  ===========  ==============  =======  ======  =================================
large   -162.2       -8,904.7        216,199  80      ``make synth SYNTH_BUILDS=large``
small   -48.2        -217.1          107,704  16      ``make synth SYNTH_BUILDS=small``
======  ===========  ==============  =======  ======  =================================

The 80 macros of the large build are 64 for the shared bins and 16 for the
private bins.

Failing paths of the large build (all 200 endpoints that the report lists):

* The bank accumulate in csw_bins (``add_near_hit_reg`` to
  ``write_value_reg``, most of the failing endpoints, in banks 3, 6, 7 and
  15). The forward of the value just written back into the adder is a
  one-cycle loop of a three-way select, a 49-bit add and the overflow clamp.
  The unit alone passes with over a nanosecond to spare, so the loop is
  sensitive to how synthesis sizes it. The clamp should leave the loop (the
  unclamped sum and an overflow flag forwarded, the clamp applied on the
  write side), or the add split into two halves with a carry select.
* The combine step of csw_out, the same paths as in the unit (products from
  ``y_reg`` and the 50-bit sums of the half sums), with the same fix.

Failing paths of the small build (11 endpoints):

* ``m_axi_awready`` to ``u_out.u_write.walk_addr_reg`` (-48.2 ps). The
  40-bit next burst address is added after the handshake. It should be
  computed ahead from registered state, so that ``awready`` only selects it.
* ``u_out.u_combine.fresh_reg`` to ``spectrum_reg`` (-18.9 ps), the
  spectrum accumulate, which should get its operands registered one stage
  earlier.

Layout
------

The layout runs unit by unit, because the large build is far past 40,000
cells (csw_conflict alone has about 78,000 in the large build). One config
(``syn/layout/config.mk``) and the SDC above serve every unit. It takes the
synthesized netlist, times the corners ``WC`` and ``BC``, places the
register files with a 2 um halo, and repairs hold to a 20 ps margin. A run
passes when the router reports no DRC violation, every signal net is routed,
no setup or hold slack is negative at either corner, and the routed netlist
is proved equal to the RTL.

============  =====  ========  =======  ========  =======  =====  ========  ===========
Unit          Build  WC setup  WC hold  BC setup  BC hold  DRC    Unrouted  Equivalence
============  =====  ========  =======  ========  =======  =====  ========  ===========
csw_fetch     large  743.09    53.80    878.15    3.74     0      0         proved
csw_index     large  1,000.08  81.52    1,416.73  15.68    0      0         proved
csw_conflict  large  415.19    79.41    1,150.47  15.71    0      0         proved
csw_out       large  204.86    74.19    751.42    13.67    0      0         proved
csw_bins      large  --        --       --        --       8,222  --        not run
csw_private   small  645.02    64.64    834.34    11.14    0      0         proved
csw_bins      small  --        --       --        --       2,224  --        not run
============  =====  ========  =======  ========  =======  =====  ========  ===========

Each row was measured by ``make pnr PNR_UNITS=<unit> PNR_BUILD=<build>``,
with slack in ps.
The csw_out layout closes with 205 ps to spare, although its synthesis
figure above is negative, because the layout buffers the high fan-out nets
that the synthesis report times unbuffered. The csw_bins layout does not
close. The router leaves 8,222 violations, 89% of them on M4, where every
pin and the power rails of the ``fakeregfile_128x64`` lie. 57% involve
``VDD`` or ``VSS``, and 31% name a register file. Extraction then refuses
the layout, so no slack is reported. A trial with a 6 um halo (``make
pnr-csw_bins.large MACRO_PLACE_HALO="6 6"``) left 8,492 violations of the
same kinds, and the small build (``make pnr PNR_UNITS=csw_bins
PNR_BUILD=small``, 16 register files) left 2,224, every one of them within
0.5 um of the left or right edge of a register file. So the fault is pin
access at the register file edge, where the signal pins sit between the ends
of the M4 power rails, and more room alone does not cure it. The next steps
are to keep the power grid and other routes off the pin edges (routing
blockages or a macro grid that stops short of them) and to place the
register files with their pin edges facing open channels.

csw_regs and the large csw_private were not laid out yet.
