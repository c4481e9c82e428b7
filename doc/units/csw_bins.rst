csw_bins design notes
=====================

csw_bins holds the two shared bin sets. Every bank has one ``csw_ram_1r1w``
of 48-bit bins per set (``SHARED_BINS / BANKS`` deep), so a bank owns two RAMs
and each set has its own read and write port. We use this to run accumulation
into one set and readout with clear of the other at full rate in the same
cycle. The large build maps each RAM onto two ``fakeregfile_128x64`` macros
(64 in all), the small build onto one (16 in all). The RTL is split into
``csw_bins`` (init, side bins, readout, set flags) and ``csw_bins_bank`` (one
bank's pipeline and its two RAMs).

Ports
-----

=====================  ====  =================================  ==========================================
Port                   Dir   Width                              Use
=====================  ====  =================================  ==========================================
``init_done``          out   1                                  both sets and the side bins are clear
``bank_valid/ready``   in    ``BANKS``                          one entry per bank a cycle, ready is
                                                                ``init_done``
``bank_marker``        in    ``BANKS``                          end of the set's job in this bank
``bank_read_error``    in    ``BANKS``                          on a marker
``bank_set``           in    ``BANKS``                          bin set of the entry
``bank_addr``          in    ``BANKS x BANK_ADDR_WIDTH``        address within the bank
``bank_weight``        in    ``BANKS x MERGE_WIDTH``            signed weight
``side_valid``         in    2                                  underflow (bit 0) and overflow updates
``side_set``           in    1                                  set of the side updates
``side_weight``        in    ``2 x MERGE_WIDTH``                signed weights, underflow low
``set_drained``        out   2                                  every bank has retired the set's marker
``set_overflow``       out   2                                  a bin or side bin of the set was clamped
``set_read_error``     out   2                                  a marker of the set carried a read error
``set_release``        in    1                                  clears the flags of ``set_release_id``
``rd_valid``           in    1                                  readout request, no ready
``rd_set``             in    1                                  set to read
``rd_side``            in    1                                  side bins instead of value bins
``rd_bin``             in    ``BIN_INDEX_WIDTH``                first bin, a multiple of ``WORDS_PER_BEAT``
``rd_data_valid``      out   1                                  three cycles after ``rd_valid``
``rd_data``            out   ``WORDS_PER_BEAT x BIN_WIDTH``     bins ``rd_bin`` up, word 0 low
=====================  ====  =================================  ==========================================

Parameters
----------

The top level sets the first four, and the two widths keep their defaults in
both builds. The formal harnesses narrow them so that the clamp can be reached
within a few cycles.

==================  =====================  =======================================
Parameter           Default                Use
==================  =====================  =======================================
``LANES``           16                     lanes of the private unit, sets
                                           ``MERGE_WIDTH``
``AXI_DATA_WIDTH``  256                    read data bus, ``WORDS_PER_BEAT`` words
``SHARED_BINS``     4096                   bins per set
``BANKS``           16                     banks, each ``SHARED_BINS / BANKS`` deep
``PRIV_WIDTH``      24                     private value width, ``MERGE_WIDTH`` is
                                           ``PRIV_WIDTH + 2 log2(LANES)``
``BIN_WIDTH``       48                     shared and side bin width, clamp limits
                                           -2^(BIN_WIDTH-1) and 2^(BIN_WIDTH-1) - 1
==================  =====================  =======================================

``csw_bins_bank`` takes ``BIN_WIDTH`` and the weight width
(``WEIGHT_WIDTH``, set to ``MERGE_WIDTH``) from csw_bins. The split adds of
the banks and the side bins need a weight wider than ``BIN_WIDTH / 3`` bits
and at most ``BIN_WIDTH`` bits wide.

Accumulation pipeline
---------------------

Each bank takes one entry a cycle and never stalls once ``init_done`` is
high. Cycle numbers count from the cycle in which the entry is accepted.

=====  ==========  ===============================================================
Cycle  Stage       Work
=====  ==========  ===============================================================
0      accept      entry registered
1      read        RAM read of the entry's set and address
2      access      RAM access, forwarding compare against the three updates ahead
3      add         operand select, 49-bit carry-select add, overflow detect
4      write       clamp, RAM write of the result; a marker retires here
=====  ==========  ===============================================================

The read in cycle 1 misses the writes of the three updates accepted just
before it (a RAM read in the cycle of a write to the same address returns the
old value). We therefore compare set and address in cycle 2 against the
updates in the add stage, the write stage and the one written a cycle
earlier. The younger of the last two is selected there and registered, so
the add stage chooses only among the update one ahead, the registered
forward value and the RAM data. Updates at every spacing are counted, back
to back included.

The add stage registers the unclamped sum with its sign and overflow, and
the write stage applies the clamp. An update that hits the one ahead of it
takes that update's sum or, if it clamped, the limit of its sign. The
operand selects are registered one-hot in cycle 2 (sum, limit, forward
value, RAM of set 0, RAM of set 1), so the operand is an AND-OR of
registers. The 49-bit add is split into parts of 16, 16 and 17 bits. The
low part ripples while the middle and high parts are added twice, once with
the weight and once with the weight plus one (formed in cycle 2), and the
carry out of each part picks the next part's sum. The one-cycle loop from
the write stage back into the add is therefore the operand AND-OR, a 16-bit
add, two carry selects and the clamp compare of the sum's top two bits,
which picks the next operand.

A sum outside the 48-bit signed range is clamped to -2^47 or 2^47 - 1 and the
set's overflow flag is set. Clamping is applied at each update, so a later
update of the opposite sign starts from the clamped value. Markers pass
through without touching the RAM. A zero weight is read and written back
like any other update.

Note that the set compare of the update one ahead can never decide a hit,
because a marker always separates two jobs in one bank. We keep it so that
the bank does not rely on that rule.

Side bins
---------

The underflow and overflow bins of both sets are flops. A side update is
registered on arrival and added with the same clamp in the next cycle, so
it is held in the bin from cycle 2, well before its job's marker can retire.
Side updates before ``init_done`` are not allowed because they have no ready.

We split the 49-bit add of each side bin as in the banks, into parts of 16,
16 and 17 bits, because the bin and its clamp form a one-cycle loop. The
middle and high parts of the weight plus one are formed from the
``side_weight`` port as the weight is registered. The add cycle then holds a
16-bit add, two carry selects, the clamp compare and the clamp select. The
bin holds the clamped value in every cycle, as before the split, and at its
ports the unit behaves cycle for cycle as before (see Verification).

Drain and set flags
-------------------

* A marker retiring in the write stage sets the bank's done bit for its set.
  Every earlier entry of that bank has been written by then.
* ``set_drained`` rises in cycle 6 of the last marker to be accepted and
  stays high until the set is released.
* ``set_overflow`` and ``set_read_error`` are sticky per set.
* ``set_release`` clears the done bits and all three flags of its set in one
  cycle.

Readout with clear
------------------

A request is registered in cycle 1, which drives the RAM read of every bank
in the addressed group and writes 0 to the same address in the same cycle.
The RAM data arrives in cycle 3 and is selected onto ``rd_data`` with
``rd_data_valid``, exactly ``CSW_READOUT_LATENCY`` cycles after the request.
With ``rd_side`` the side bins are read and cleared in cycle 1 and delayed
to cycle 3. On the four-word bus a request for bin 0 returns underflow,
overflow, 0 and 0. On the one-word bus bins 0 and 1 return underflow and
overflow.

Readout must only address a drained set. Accumulation of that set cannot
meet the readout because no entry of it arrives before the release.

Init
----

After reset all banks clear both sets in parallel, one address a cycle, so
``init_done`` rises ``SHARED_BINS / BANKS`` cycles after reset ends (256 in
the large build, 128 in the small). The side bins are held at 0 until then.
``bank_ready`` stays low during init, so an entry offered early is taken in
the first cycle of ``init_done``.

Synthesis
---------

Before the side bin split, the side bin add was the worst path of the small
build (``side_weight_reg`` to a side bin's ``value_reg``, 6.2 ps of slack in
``make synth`` on commits ``596330b`` and ``2e3a09e``). After it, no side bin
path is among the 200 worst endpoints of either build. The worst path of
csw_bins in the small build is then the bank's operand select
(``add_take_ram_reg`` to ``add_take_limit_reg``, 222.6 ps), and the small
build's worst path lies in csw_fetch. The synthesis and timing notes (Whole
design) give the paths of every build.

==============  =======  ===========  =======  ======
Build           Commit   Worst slack  Cells    Macros
==============  =======  ===========  =======  ======
large           557be14  1,054.0      233,659  80
small           557be14  64.4         111,941  16
large           1864964  1,054.0      233,659  80
small           1864964  64.4         111,941  16
==============  =======  ===========  =======  ======

Each row is the whole design from ``make synth`` in a clean copy of its
commit, with slack in ps at the slow corner. The unit alone
(``make synth SYNTH_UNITS=csw_bins`` on commit ``557be14``) meets the clock
by 1,218.1 ps with 28,526 cells and 64 macros (large) and by 1,244.3 ps with
13,235 cells and 16 macros (small). Its worst paths now run from the
``side_weight`` port into the carried weight registers under the 30% input
budget of the SDC. In the whole design that port comes straight from a
register of csw_conflict.

Layout
------

Every signal pin of the register file lies on one long edge. The layout
config places the files in a grid of pairs with a 3 um halo, every pin on an
M4 track and every pin edge about 2 um from the M5 stripes.

* In the large build the two files of a set share their write data and
  address pins, so they face each other across one channel.
* In the small build the two sets of a bank stand back to back with their
  pins outward, each pin edge halfway between two M5 tracks.

The small unit, the bank alone and a unit of 4 banks of the large bank size
route with no router violation and meet timing at both corners. The full
large unit (64 files) leaves 1,724 router violations at the pin edges
(``make pnr-csw_bins.large`` on commit ``9b7a6eb``), so the unit is signed
off at the reduced sizes. After the side bin split (commit ``557be14``) the
small unit and the unit of 4 banks were laid out again and passed, and the
full large unit stopped as before, with 1,924 router violations. The
synthesis and timing notes (Layout, Shared bins) give every run.

Verification
------------

The unit testbench (``dv/units/bins``) drives random bank streams with
random gaps against a model written from the bank queue and readout rules,
reads out and checks every bin of each set after its drain, and releases
it. Readout of one set overlaps accumulation of the other. Every scenario
runs on both builds.

==============  ==============================================================
Test            Content
==============  ==============================================================
bins-forward    one bin and its neighbours at every spacing from 0 to 6 idle
                cycles, sets alternating on the same addresses
bins-random     random addresses, weights and gaps over six jobs, side bins
bins-drain      marker-only jobs, one loaded bank, markers up to 105 cycles
                apart
bins-clamp      bins and side bins walked exactly to both 48-bit limits (no
                flag), then past them (flag), then back
bins-reset      reset in mid-traffic, then the same checks on fresh jobs,
                which also checks the init clear
==============  ==============================================================

The bound checker (``csw_bins_checker``) asserts the bank handshakes, that
nothing enters a drained set, readout only of a drained set with data
exactly three cycles later, held set flags until release, and release
clearing them.

Equivalence of the side bin split
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make bins-equiv`` synthesizes csw_bins of commit ``2e3a09e``, the last
before the split, with the parameters of each build, and proves the current
RTL equal to that netlist at the unit's ports. Both designs are held in reset
for two cycles first. Registers are matched freely, not one to one, because
the split adds the carried weight registers, and the register files are
compared at their pins.

=====  =======================  =====  =======
Build  Result                   Time   Budget
=====  =======================  =====  =======
large  proved equal             128 s  3,600 s
small  proved equal             83 s   3,600 s
=====  =======================  =====  =======

Both runs are on the RTL of commit ``557be14``. On the same RTL all ten unit
tests, the formal tasks ``csw_bins.prove``, ``csw_bins.reach``,
``csw_joint.sums`` and ``csw_joint.reach``, the two harness simulations
(``formal-sim-bins``, ``formal-sim-joint``) and the 72 top-level tests of
both builds were run. All passed but ``top-small-measure-spectral``, which
fails as listed in the known issues with its completion latency (453 cycles
against 400), a limit unrelated to the bins. Of the four mutant rows of
csw_bins and csw_bins_bank, M14 and M33 were killed by ``bins-random-large``
and M16 and M17 survived and remain waived. The rows ran on the same RTL in
the working tree, because the mutant runner reads every block first and the
HDR block did not yet read on commit ``557be14``. No row covers the side bin add
itself. Three faults planted by hand in a copy (the middle carry, the
carried high weight and the middle carry select) were each caught by
``bins-random-large`` through its side bin readout checks, but they are not
rows of the table.
