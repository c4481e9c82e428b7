# Coswig

This repository holds three image-processing blocks of the Coswig family.
Each has its own top, file list, specification, register header and tests,
and an integrator can take any one alone.

| Block | Top | What it does | State |
|---|---|---|---|
| Coswig-HIST | `csw_hist_large`, `csw_hist_small` | histograms, scatter-add and Mapped Real Transform spectra | release 1.0 |
| Coswig-CCL | `csw_ccl` | connected-component labeling and blob statistics | release 1.0 |
| Coswig-HDR | `csw_hdr` | multi-frame HDR merge and temporal denoise | in development, `VERSION` 0.1 |

All three run on one clock at a 384 MHz target in ASAP7, with AXI4 masters
for memory and an AXI4-Lite slave and one level interrupt for software. They
share the modules of `rtl/common`: the AXI4-Lite slave channels, the byte
merge, the descriptor and completion queues of the register units, the
write retirement queue of the CCL and HDR output units, and the FIFO, skid
buffer and RAM wrappers. Coswig-HIST and Coswig-CCL also share the pixel
fetch unit (`csw_fetch`).

## Coswig-HIST

Coswig-HIST is an image histogram and scatter-add engine. It reads a region
of interest over an AXI4 read master, turns each pixel into a bin and a
signed weight, accumulates exact sums in 48-bit shared bins (with 24-bit
private bins per lane for small jobs), and writes the bins, or the spectra of
its Mapped Real Transform mode, over an AXI4 write master. Software queues
jobs through a 32-bit AXI4-Lite slave and learns of completions through one
level interrupt.

```
 s_axil --> csw_regs --(job context)--> fetch, index, private, out      irq <-- csw_regs
               ^  ^ set release, retirement
 m_axi AR/R --> csw_fetch --> csw_index --> csw_private --> csw_conflict --> csw_bins
                                                                              |  ^ readout
 m_axi AW/W/B <------------------------------------------------------------- csw_out
```

### Builds

| Build | Top | Lanes | Bus | Shared bins | Banks | Private bins per lane |
|---|---|---|---|---|---|---|
| large | `csw_hist_large` | 16 | 256 bits | 4,096 in two sets | 16 | 256 |
| small | `csw_hist_small` | 4 | 64 bits | 1,024 in two sets | 8 | 64 |

One clock (384 MHz target in ASAP7) and one synchronous active-low reset.

### Features

- Histograms of 8-, 10-, 12- and 16-bit pixels with shift, offset,
  underflow and overflow bins, and a tile grid of any tile size with up to
  the shared bin count of tiles times bins.
- Private 24-bit bins per lane for single-tile jobs of up to 256 bins (64 in
  the small build), with threshold flush at half range, a periodic sweep and
  an end flush into the shared bins. Results are exact on either path.
- Spectral jobs: the phase bins of the Mapped Real Transform for N x N
  blocks (N even, 4 to 64) and up to 8 frequency pairs, and the combine step
  to the 2-D DFT coefficients with Q1.17 twiddles.
- Two bin sets, so one job accumulates while the previous one is read out
  and written. A 16-entry descriptor queue and a 16-entry completion queue.
- AXI4 bursts that never cross 256 bytes, up to 32 reads outstanding, write
  strobes on the last beat, and every error case of the specification
  (bad descriptor, read and write response errors, full queue, unmapped
  register, 48-bit clamp).

The specification is `doc/interface.rst`, and the register header is
`include/csw_regs.h`.

### Measured results

The figures below use 256x256 random 12-bit pixels on bus-aligned rows,
120-cycle read and write response latency, no backpressure and registers at
reset values. The private jobs spread their pixels over every value bin
(`SHIFT` 4, small build 6) and the shared job over every shared bin (`SHIFT`
0, small build 2). Throughput is pixels over the cycles from the first to
the last pixel beat accepted. Latency runs from the last pixel beat accepted
to the interrupt. The first seven rows are from
`make test-top-large-measure test-top-small-measure` on commit `bc48dff`.
`make regress REGRESS_TESTS=measure SEEDS=3` on commit `dc96976` gave the
same figures on seeds 1 to 3, except the large build's shared job (12.56 to
12.59, the table gives the lowest).

| Measurement | Large | Target | Small | Target |
|---|---|---|---|---|
| Random pixels over 256 (small: 64) private bins, pixels a cycle | 16.00 | 15.5 | 4.00 | 3.8 |
| Flat frame, private path, pixels a cycle | 16.00 | 15.5 | 4.00 | 3.8 |
| Random 8-bit rows 5 bytes off alignment, pixels a cycle | 16.00 | 15.5 | 3.94 | 3.8 |
| Random pixels over 4,096 (small: 1,024) shared bins, pixels a cycle | 12.56 | 10 | 4.00 | 2.5 |
| Private job with a sweep every 4,096 (small: 700) cycles, pixels a cycle | 15.52 | 15.5 | 3.82 | 3.8 |
| Private job with a sweep every 600 cycles, pixels a cycle | not run | 15.5 | **3.786** | 3.8 |
| Completion latency, private histogram, every private word of every lane dirty, cycles | 347 | 400 | 251 | 400 |
| Completion latency, spectral N 64 with 8 pairs (j + 1, 3j), 8-bit pixels, cycles | 380 | 400 | **453** | 400 |
| Completion latency, spectral N 64 with 8 pairs (0,8), 8-bit pixels, cycles | 284 | 400 | **580** | 400 |
| Completion latency, direct histogram over every shared bin, cycles | 1,190 | 1,521 | 1,178 | 1,270 |
| Completion latency, 8-bit direct histogram, every group on one bank, cycles | 557 | 577 | 357 | 378 |
| Completion latency, 16-bit bank walk of the large build, cycles | 578 | 753 | | |

The 400-cycle limit of the interface specification (Performance) is for a
job with every private entry dirty. Jobs off the private path are bounded by
the same section at `40 + B + L + LANES * H` cycles, where `B` is the
output beats, `L` the write response latency and `H` the lane beats that can
wait for bank replays. The last three rows check that bound, and the small
build's N 64 spectral jobs are held to it (632 cycles) besides the 400. The
completion latency rows of spectral and direct jobs are from
`make test-top-<build>-measure-spectral` and `-measure-direct` on commit
`f0d0bcc` (`9369cf0` for the one-bank histogram).

Synthesis for ASAP7 at the slow corner, 2,604 ps (`make synth` on commits
`557be14` and `1864964`, the same figures on both, details in
`doc/synthesis.rst`):

| Build | Worst slack | Cells | Macros |
|---|---|---|---|
| large | +1,054.0 ps | 233,659 | 80 `fakeregfile_128x64` |
| small | +64.4 ps | 111,941 | 16 `fakeregfile_128x64` |

The private lane makes its forwarding compares one stage ahead of its add
(commit `af8a5f3`), and the side bins of csw_bins split their 49-bit add
into carry-select parts as the banks do (commit `557be14`, proved equal to
the unit before the split by `make bins-equiv`). Neither change alters
behaviour at the units' ports. After the split no side bin path is among
the 200 worst endpoints. The small build's worst path is now in csw_fetch
(`u_align.ptr_reg` to `u_align.pixels_left_reg`, through nets of 25 to 79
loads that synthesis left unbuffered). The large build's worst path is still
the input path from `m_axi_awready` into the write response FIFO of
csw_out. The small build's margin is in the known issues.

Layout (`make pnr`, details and every figure in `doc/synthesis.rst`) runs
unit by unit, because each build is far past 40,000 cells. Each unit is
synthesized alone with its build's parameters and laid out from one config
and one SDC, timed at the WC and BC corners, and its routed netlist is
proved equal to its RTL. `make pnr` passed on commit `84abbf8`: all 15 runs
(every unit of both builds, with csw_bins of the large build at reduced size)
route with no router violation and no unrouted net, meet setup and hold at
both corners and are proved equal to their RTL. The units changed since were
laid out again and passed the same way: csw_private of both builds on
`af8a5f3` (`make pnr PNR_RUNS="csw_private.large csw_private.small"`) and
csw_regs of both builds on `1241bad`, after the move of its slave to
`rtl/common`. csw_bins of the small build and of 4 banks were laid out
again on `557be14` after the side bin split and passed. The least setup
slack is 319.4 ps at WC (large csw_private, `af8a5f3`) and the least hold
slack 5.8 ps at BC (csw_bins of 4 banks at the large bank size, `557be14`).

Gate level (`make gls` and `make gls-equiv` on commit `48518f1`): the
`mixed` test (20 jobs on both paths and both modes) passed on both netlists
with the testbench's scoreboard, and both netlists, started from unknown
state, left reset with every control output known and ran a job to its
completion record. Each whole synthesized
build was proved equal to its RTL (large in 193 s, small in 65 s).

Proofs (`make formal` on commit `dc2a13b`, run alone,
described in `doc/formal.rst`): all 25 HIST tasks passed. A task also fails when
its model holds no assertion (or no cover) or fails the Yosys check.
Thirteen are proofs for every state by k-induction, eight are bounded at
depths of 8 to 25 cycles, and four show by cover traces what the bounded
depths reach.

Coverage (`make coverage` in the runs of `.ci/run` on commits `33f2658`
and `117d4a3`, the same figures in both, described in `doc/coverage.rst`): 98.7% of the lines and 99.2% of the
branches of the HIST RTL over both builds (large 98.7% and 98.9%, small 98.6% and 97.5%), with no
exclusion. Of the 214 cover points (covergroup bins and cover properties),
210 were hit over both builds, and the four others are cross bins that
cannot occur, waived with their reasons in `dv/coverage/cover_waivers.txt`.

Mutants (`make mutants` on commit `dc2a13b`): 27 of the 30 deliberate test
bugs were caught by their tests, M13 was proved equivalent to the design by
Yosys's SAT equivalence check of depth 5 (`mutants/prove.sh`), and M16 and
M17 are waived with their reasons in `mutants/waivers.txt`. Three rows whose
lines moved into the shared register modules left the table
(`mutants/removed.tsv`), and M66 to M68 were drawn on the register unit in
their place.

Seed sweep (`make regress`, outside CI, described in `doc/verification.rst`):
2,364 runs of the random and backpressure top-level tests on both builds
passed, over seeds 1 to 116 for the mixed, error and race tests and 1 to 20
or 1 to 10 for the others (commits `59311d6` and `3a40dea`).

### Release 1.0

Release 1.0 is the first release of the block. The `VERSION` register reads
`0x00010000` (major 1, minor 0). It contains every feature of the
specification in both builds: histograms on the private and direct paths with
tiles and side bins, spectral jobs with the combine step, two bin sets, the
descriptor and completion queues, the interrupt, and every error case of the
specification. No data corruption or hang is known. The known issues below
are missed targets, limits of the proofs and layouts at reduced size, and
weaknesses, and each names its test or run.

A last read of the RTL found two faults, both fixed before
the release, each with a test that fails on the old RTL:

- csw_fetch read 16-bit rows wrongly, and the job hung, when a row's end lay
  2^17 bytes or more past the start of its first beat (WIDTH near 65,535).
  Its row byte counts are now one bit wider (`fetch-wide-*`,
  `top-*-hist-wide-rows`).
- csw_private kept a bin whose new value was exactly -2^22, although its
  magnitude had reached half range. It is now flushed (`private-threshold-*`).

The same work found that the shared bin proof had held two address bits of
bank 1 constant through a harness fault. It was fixed, and a misrouted
address that the old proof passed now fails it (`doc/formal.rst`).

Checks that were not run for this release:

- a gate-level simulation with timing (the netlist runs use zero delays and
  no timing annotation), and the bound RTL checkers on the netlist;
- a layout of either build whole, and of the full large csw_bins (see below);
- design rule and layout-versus-schematic checks beyond the router's own
  (the ASAP7 flow has no sign-off deck here), power and IR-drop analysis,
  and scan insertion.

### Known issues

Each item names its test or run. Tests listed in `dv/known_issues.txt` run
in `make test` and are reported there. They do not fail it as long as every
error they print holds the text given in that list and the simulator
reports no failed assertion, other error or crash.

- `top-small-measure-spectral`: the small build's full spectral job (N 64,
  8 pairs, 8-bit pixels) misses the requirement of completion within 400
  cycles of the last pixel beat. It runs on the direct path and writes 272
  beats on the 64-bit bus, which with the 120-cycle write response take 392
  cycles alone. It took 453 cycles with pairs (j + 1, 3j) and 580 with all
  eight pairs (0,8), which put the four lanes of every group on distinct
  bins of one bank. The test holds both to 632 cycles, the specification's
  bound for this job, which holds for every pair set. The large build takes
  380 and 284.
- `make pnr-csw_bins.large`: the full large csw_bins (64 register files)
  leaves 1,724 router violations at the register file pin edges (commits
  `f779fdb`, `9b7a6eb` and `84abbf8`), after two placement changes that
  brought it down from 2,436.
  `make pnr` signs csw_bins off at reduced size instead: the bank alone at
  the large size and a unit of 4 banks of the large bank size, lanes and bus
  width, as `syn/layout/runs.mk` says.
- `make formal`: the proofs run at 2 lanes and 8 bins with narrow widths, and
  several are bounded or hold only modulo a narrow account:
  - csw_private: conservation per bin follows from accounts proved by
    induction, with the ledger at 2 bits inside `make formal` (modulo 4) and
    at 3 bits only in `make formal-extra`. The step from those accounts to
    conservation is argued in `doc/formal.rst`, not checked by the tool. Job
    completion, marker order and the marker bound are bounded at depth 16
    (18 outside the target).
  - csw_conflict: the total balance is proved by induction modulo 4 and to
    depth 8 modulo 16. The 4-bit ledger and queue accounts do not finish and
    stay in `make formal-extra`. With two lanes the merge's 3:2 compressor is
    in no proof, and only simulation (`conflict-merge-large` and the
    large-build top-level tests) exercises it.
  - The joint proof of csw_private, csw_conflict and csw_bins is bounded at
    depth 25, which reaches the first drains but no clamped bin and no second
    job in a set. Clamps are checked in its simulation.
  - The fetch order proofs are bounded at depth 16.
- The protocol model of the private pipeline (`make model`) uses weights of
  +1 and at most two pixel beats a job to stay within five minutes; its header
  lists what it leaves out.
- Merges, bank conflicts and flush races are counted by bound cover modules
  in the simulator's runs. Six cover properties that need a full bank queue
  or a flush race at one exact cycle (a lane held by a full queue,
  `bank_ready` low with entries waiting, a marker waiting for room, a sweep
  pass dropped, a threshold at the end flush read, a threshold with a sweep
  flush) are hit only in the unit tests.
- Whole-design synthesis of the small build moves by 100 ps and more from
  one build to the next. It failed by 71.2 ps on commit `84abbf8`, met the
  clock by 70.3 ps on `48518f1`, by 222.8 ps on `af8a5f3` and by 6.2 ps on
  `596330b`, where the side bin add of csw_bins was the worst path. After
  that add was split, `make synth` gave 64.4 ps on `557be14` and on the next
  commit `1864964`. The aim of 150 ps on two consecutive commits is not met
  after two attempts in the RTL; the best figure is the 222.8 ps of
  `af8a5f3`. The worst path is now in csw_fetch (`u_align.ptr_reg` to
  `u_align.pixels_left_reg`, unchanged RTL, through unbuffered nets of up to
  79 loads). Each unit alone keeps 770 ps of slack or more, and layout runs
  unit by unit, so no whole-design path is timed after placement.
- The large build's worst whole-design path is an input path from
  `m_axi_awready` to the write response FIFO of csw_out (+851.5 ps on
  `596330b`, +1,054.0 ps on `557be14` with csw_out unchanged). csw_out alone
  meets the clock in layout with 351.0 ps at WC.
- The register unit's equivalence after its slave moved to `rtl/common` was
  shown by the open equivalence flow (`make regs-seq-equiv`, Yosys and ABC,
  large in 1,055 s and small in 1,043 s on `622dc0c`), which starts both
  designs with every register at 0. The team's equivalence checker gave no
  answer within an hour for csw_regs (`make regs-equiv` runs it for
  csw_ccl_regs only, where it proves equality).
- The completion bound of direct jobs holds for a job alone in the block
  with no write backpressure. Its margin is small in the worst case: the
  8-bit histogram with every group on distinct bins of one bank took 557
  cycles against 577 in the large build and 357 against 378 in the small
  one (`make test-top-<build>-measure-direct` on `9369cf0`).
- The BC hold slack of every layout run is positive but under the 20 ps
  margin that the hold repair aims for (5.8 to 19.3 ps, `make pnr`, commits
  `84abbf8`, `48518f1` and `557be14`).
- The layout check reads the worst slack of each corner, and does not check
  that the corner timed any path. A run whose constraints time nothing would
  show a large positive slack.
- `.ci/run` prints the free disk space but does not check it. A run needs
  about 0.5 GB of build folder, and a machine with less free space would fail
  part way through.
- The fetch proofs use 4-bit image sizes, so faults that need wide rows are
  found only in simulation (`fetch-wide-*` and `top-*-hist-wide-rows`).
- `make formal` fails a proof whose model holds no assertion or whose Yosys
  check finds a problem, but it does not check that a proof's assumptions can
  all be met at once. The cover tasks show that the bounded harnesses reach
  the states they name.
- Private jobs with the sweep on are checked by their bin sums, and not beat
  by beat, because the model does not follow when a sweep flush lands.
- `top-small-measure`: with a sweep every 600 cycles the small build keeps
  3.786 pixels a cycle on the 256x256 private job
  (`small-random-priv-bins-sweep-600`), against its 3.8 target, and the test
  holds it to 3.78. Each pass stalls intake for up to 32 cycles, which
  allows at most 4 x (1 - 32/600) = 3.787. The interface specification
  (Performance) gives periods of 700 cycles or more for the target, and the
  same job keeps 3.82 at 700.
- The FIFO checker asserts no pop on an empty FIFO only where the reader
  looks at `pop_valid`. Pops given as commands (the index, private and output
  context and burst FIFOs) rely on the unit checkers, and of those only the
  fetch checker asserts it. Order in FIFOs deeper than 16 entries is checked on one sampled
  entry at a time.
- Items of the last read of the RTL that were left for a later release.
  None changes a result while the memory keeps the AXI protocol.
  - csw_out's combine latency (6 cycles) and csw_bins' 3-cycle readout delay
    are written by hand and must agree with the combine step's depth and
    `CSW_READOUT_LATENCY`. The data tests fail on a mismatch, and no
    assertion checks it.
  - csw_out_write's `bready` does not look at its response FIFO, so a slave
    that sent a write response with no burst outstanding, against the AXI
    protocol, could retire a job early.
  - `m_axi_rready` follows the pixel pipeline's ready within the cycle, as
    the specification states. There is no skid buffer on the R channel.
  - Some widths are written as numbers (in csw_out, csw_out_combine, the
    twiddle table's ports, csw_regs_queue's descriptor fields, csw_index's
    sizes, and csw_conflict's slot and free widths beside its queue depth),
    the token kinds are written out in both fetch modules, and csw_index,
    csw_private, csw_conflict and csw_fetch_align assign registers in clocked
    blocks without `_next` signals.
  - The combine step's `busy` output and the `CSW_MODE_*` and
    `CSW_FORMAT_16` defines are not used.

## Coswig-CCL

Coswig-CCL finds the connected components (blobs) of a thresholded image in
one raster pass and writes one statistics record per blob. It reads a region
of interest over an AXI4 read master, marks each pixel whose value lies in a
window as foreground, turns each row into runs, and joins the runs of two
rows at a time with a streaming union-find over a pool of 1,024 recycled
labels. A blob's record is written over the AXI4 write master as soon as the
row after its last row shows that it is complete. The block never stores the
image or a label image. It is a block of its own, with its own top and file
list (`csw_ccl`, `rtl/ccl.f`), and builds and tests without Coswig-HIST. The
two blocks share only the pixel fetch (`csw_fetch`) and the modules of
`rtl/common`.

```
 s_axil --> csw_ccl_regs --(job context)--> fetch, runs, walk, out     irq <-- csw_ccl_regs
               ^ retirement
 m_axi AR/R --> csw_fetch --> csw_ccl_runs --> csw_ccl_walk <--> csw_ccl_labels
                                                    |
                                                    v  gathers, commits, emits
                                                csw_ccl_stats --> csw_ccl_out --> m_axi AW/W/B
```

One build is shipped: 16 pixels a group, a 256-bit memory bus, ROIs of up to
4,096 x 4,096 pixels and 1,024 labels. One clock (384 MHz target in ASAP7)
and one synchronous active-low reset.

### Features

- 8-, 10-, 12- and 16-bit pixels, a foreground window on the pixel value,
  and 4- or 8-connectivity chosen per job.
- Records of 64 bytes: area, bounding box, and the sums of x, y, x^2, y^2,
  xy and the pixel values, exact for a full 4,096 x 4,096 frame of 16-bit
  pixels, written in a fixed emission order.
- One walk step a cycle, with a lookahead that hides the label table reads,
  an open-class stack whose top entries sit in flops, and an end-of-row
  replay that forwards among its in-flight entries.
- A minimum-area filter, an output capacity, and found, written and filtered
  counts in each completion record.
- An 8-entry descriptor queue, an 8-entry completion queue reserved at
  dispatch, a level interrupt, and every error case of the specification
  (bad descriptor, full queue, read and write response errors, label
  overflow, unmapped register). Whether a job runs out of labels depends on
  the image alone, and a job whose every three consecutive rows hold at most
  1,024 runs cannot.

The specification is `doc/ccl_interface.rst`, the unit interfaces are in
`doc/ccl_microarchitecture.rst` with design notes per unit in `doc/units/`,
the test plan is `doc/ccl_verification.rst`, and the register header is
`include/csw_ccl_regs.h`.

### Release 1.0

Release 1.0 is the first release of the block. The `VERSION` register reads
`0x00010000` (major 1, minor 0). It contains every feature of the
specification: the foreground window in every pixel format, both
connectivities, the full record, the area filter, the capacity, the three
counts, both queues, the interrupt and every error case. No data corruption
or hang is known. Every figure below was measured on the merged RTL of the
release (commit `596330b`, whose RTL later commits leave unchanged) unless
it names another commit.

### Measured results

Figures from `make test` in the run of `.ci/run` on commit `dc2a13b`, with a
120-cycle read and write response latency and no backpressure. Throughput is
the ROI's pixels over the cycles from the first read address handshake to
the retirement of the job. Completion latency runs from the last pixel beat
accepted to the interrupt.

| Measurement | Measured | Target | Test |
|---|---|---|---|
| Typical mask, 1,024 x 1,024 8-bit, 200 ellipses, 8-connectivity, pixels a cycle | 15.85, 15.87, 15.81 (three seeds) | 14 | `ccl-measure-typical` |
| Typical mask, completion latency, cycles | 167, 170, 165 | 400 | `ccl-measure-typical` |
| 512 x 512 checkerboard, 4-connectivity, pixels a cycle | 0.980 | 0.9 | `ccl-measure-checkerboard` |
| 512 x 512 checkerboard, 8-connectivity, pixels a cycle | 0.979 | 0.9 | `ccl-measure-checkerboard` |
| Walk, least slack of a row against its cycle bound, cycles | 5 | 0 | `ccl-uf-row-bound-*` |

The walk needs 11 of the 16 cycles that the specification allows it between
rows for its refill. On the checkerboards the walk, label and statistics
units alone take 1.02 cycles a pixel (`ccl-uf-row-bound-c4` and `-c8`), so
the whole block stays close to the walk's own rate there.

Synthesis for ASAP7 at the slow corner, 2,604 ps (`make synth-ccl` on commit
`596330b`, details and each unit alone in `doc/ccl_synthesis.rst`): worst
slack +470.5 ps, 81,518 cells and 98 macros (96 `fakeregfile_128x64`, 2
`fakeram7_2048x39` for the run buffer). The worst paths run from the walk's
chain root into its command queue.

Layout (`make pnr`, or `make pnr-ccl` for the CCL runs alone; every figure
and the placements tried are in `doc/ccl_synthesis.rst`): the block is laid
out whole, and each of its units alone, from one config and the block's own
SDC, timed at the WC and BC corners, and each routed netlist is proved equal
to its RTL. All seven CCL runs route with no router violation and no
unrouted net, meet setup and hold at both corners and are proved equal. The
fetch unit has the parameters of the large HIST build, whose run serves
both. Slack is in ps.

| Run | WC setup | BC hold | Area of cells and macros, um2 | Utilization | Commit |
|---|---|---|---|---|---|
| `csw_ccl.ccl` (whole block) | 79.8 | 11.1 | 52,600 | 45.7% | `f60a8ea` |
| `csw_ccl_regs.ccl` | 843.8 | 18.3 | 2,229 | 52.9% | `44767b9` |
| `csw_ccl_runs.ccl` | 448.9 | 17.9 | 3,636 | 51.4% | `44767b9` |
| `csw_ccl_walk.ccl` | 320.1 | 12.5 | 11,378 | 27.7% | `0038d82` |
| `csw_ccl_labels.ccl` | 268.9 | 14.3 | 12,303 | 42.8% | `0038d82` |
| `csw_ccl_stats.ccl` | 681.7 | 12.5 | 18,882 | 27.5% | `f60a8ea` |
| `csw_ccl_out.ccl` | 596.0 | 17.4 | 2,910 | 57.1% | `44767b9` |

Each of these commits has the RTL of `596330b`. The statistics unit and the
whole block routed clean only once a V4 obstruction along every register
file pin edge kept the router from crowding the vias of neighbouring pins
onto the first M5 track. Before that they left 1,240 and 3,025 violations.
The whole block's worst WC path runs from `rst_n` to `m_axi_rready` (see the
known issues).

Gate level (`make gls GLS_BLOCKS=ccl` on commit `596330b`): the top-level
tests `smoke`, `random`, `errors`, `reset` and `label-overflow` passed on the
synthesized `csw_ccl` with the macro models, each once with every flop at 0
and once with every flop at a random value at start, and the netlist started
from unknown state left reset with every control output known
(`gls-ccl-x-start`), 11 runs in all. The whole synthesized `csw_ccl` was
proved equal to its RTL by the equivalence checker in 90 s
(`make gls-equiv GLS_BLOCKS=ccl`, same commit).

Proofs (`make formal` on commit `dc2a13b`, described in `doc/formal.rst`):
14 CCL tasks passed beside the 25 of Coswig-HIST, all 39 in 9 minutes with
four at once. At 8 labels and rows of 8 pixels, six proofs by k-induction
show that the label unit never hands out a live label, holds every label
once between jobs and after every rebuild, makes a fresh label its own
parent before any read can reach it, and replays each row's merge log to the parents of
a sequential replay (review case C1). Two proofs by PDR show that the walk's
open-class stack always has its top entry in flops and that it is the top of
a reference stack. Three bounded proofs of the walk, label and statistics
units together check the conservation of area, sum of x and sum of values
at each job marker (depth 42), the walk's own ledger (depth 38), and the
per-row cycle bound with the label unit's row-end time (review case C3,
depth 40). Three cover tasks show what the harnesses reach.

Coverage (`make coverage` in the runs of `.ci/run` on commits `33f2658`
and `117d4a3`, the same figures in both, described in `doc/coverage.rst`): the CCL tests reached 99.7% of the lines
(1,431 of 1,435) and 99.8% of the branches (592 of 593) of the files of
`rtl/ccl.f`, shared files included (the output unit's write retirement
queue now among them), with no exclusion. Of the 253 cover points
(covergroup bins and cover properties), 243 were hit, and the ten
others are cross bins that cannot occur, waived with their reasons in
`dv/coverage/cover_waivers.txt`.

Mutants (`make mutants` in the run of `.ci/run` on commit `33f2658`): of
the CCL block's 30 rows, 25 were caught by their tests, M36, M50 and M60
were proved equivalent by `mutants/prove.sh`, and M53 and M55 are waived
with their reasons in `mutants/waivers.txt`. Four rows whose lines moved
into shared modules left the table (`mutants/removed.tsv`): two into the
register slave and queues, replaced by M69 and M70 on the register unit,
and two into the write retirement queue, replaced by M71 and M72 on the
output unit.

Seed sweep (`make regress-ccl SEEDS=32`, outside CI, on commit `596330b`):
all 1,152 runs of the 36 random and stress tests passed over seeds 1 to 32.

### Known issues

- `make formal` proves the CCL units at 8 labels and rows of 8 pixels (the
  walk stack at 16 entries of one-bit labels). The label unit's ownership and
  replay proofs and the walk stack proofs hold for every state by induction.
  The proofs of the walk, label and statistics units together are bounded:
  sums conservation at depth 42, the walk ledger at 38, and the row and
  row-end bounds at 40, which reaches one-row jobs only. A job with a union
  needs about 58 steps, and the depth-60 tasks (`make formal-extra`) time out
  at steps 41 and 52. Conservation across unions, gathers and record
  forwarding is therefore checked in simulation only (`formal-sim-ccl-uf`
  and the record checks of every union-find and top-level test), and label
  overflow is reached by no proof.
- The per-row cycle bound of the walk is checked in the union-find testbench
  at its ports and in the bounded progress proof; the top-level tests check
  only the whole job's throughput.
- Every ready and valid output of the CCL units is held low in reset by an
  AND with `rst_n`, so `rst_n` reaches `m_axi_rready` and some RAM enables
  through logic alone. The hold repair buffers `rst_n` into a long chain,
  and `rst_n` to `m_axi_rready` is the worst WC path of the routed block
  (79.8 ps); an earlier placement left a path from `rst_n` into the fetch
  unit with only 0.36 ps after the clock tree. A reset flop per unit would
  take `rst_n` off these paths.
- `irq` is a level, so records that retire close together share one rise of
  it. `ccl-mixed` checks that every record is reached through the interrupt,
  and not that each job has a rise of its own.
- Write bursts reach four records only when the write address channel holds
  records back; with a slow write data channel they stay at three or fewer.
  `ccl-capacity-burst` forces four-record bursts through `awready` to place
  a capacity cut inside one.
- The top-level reset test holds reset for two sampled edges or more. A
  one-cycle reset is tested only in the union-find testbench
  (`ccl-uf-reset-pulse`).
- The statistics record RAM is not cleared. A record is right because the
  walk always sends a label's first command as a fresh commit, which the
  union-find and top-level tests check through the records only.
- The top-level checker binds to three internal names of the walk and label
  units (`marker_push`, `final_go`, `live_reg`).
- The gate-level runs use zero delays and start the macro models' words at
  X; the random start sets flops only.
- The BC hold slack of every CCL layout run is positive but under the 20 ps
  margin that the hold repair aims for, as in the HIST units.
- The equivalence proof of mutant M36 at the walk's top took 534 s on a
  loaded machine, against the 900 s budget of `mutants/prove.sh`; a slower
  machine could count it as a survivor.
- The run extraction was tested with 16 lanes only, the shipped value, and
  `csw_ccl_out` supports only the 256-bit bus.

## Coswig-HDR

Coswig-HDR merges up to four raw exposures of one scene into one 24-bit
linear frame and blends it with the previous output frame under a 3x3
motion measure (temporal denoise). For each job it reads the exposures
(longest first) and, with denoise, the previous frame over the AXI4 read
master, linearizes each exposure with a black level per position in the 2x2
pixel quad and a gain, blends neighbouring exposures across a knee with a
ghost test that falls back to one exposure where the scene moved, blends
the result with the previous frame by a factor chosen from the local motion,
and writes one 32-bit word a pixel (value, ghost flags, clipped flag and
motion index) over the AXI4 write master. Demosaic, white balance and tone
mapping are left to the camera pipeline around it. It is a block of its
own, with its own top and file list (`csw_hdr`, `rtl/hdr.f`), and builds
and tests without the other two blocks. It shares only the modules of
`rtl/common` with them.

```
 s_axil --> csw_hdr_regs --(job context, parameter sets)--> every unit     irq <-- csw_hdr_regs
               ^ retirement
 m_axi AR/R --> csw_hdr_fetch --(groups: E exposures + previous)--> csw_hdr_merge
                (landing ring)                                           |
                                                                         v  merged value, flags
                 m_axi AW/W/B <-- csw_hdr_out <--(output words)-- csw_hdr_tnr (line buffers)
```

One build is shipped: 8 pixels a group, a 256-bit memory bus, frames of up
to 4,096 x 4,096 pixels, up to 4 exposures and 4 parameter sets. One clock
(384 MHz target in ASAP7) and one synchronous active-low reset. The block is
in development: every feature of its specification is built and tested at
the top level, and `VERSION` reads `0x00000001` (0.1) until its release.

### Features

- 10-, 12-, 14- and 16-bit raw exposures, one to four a job, in 16-bit
  containers; output and previous frames of 32-bit words, which may be the
  same frame (an in-place update).
- Four parameter sets, each with a gain (Q12.8) and four black levels per
  exposure, a knee, slope and ghost threshold per exposure pair, the
  saturation level, and the denoise tables (difference shift, a shift per
  octave of the previous value, a 16-entry blend table). A set is locked
  while a queued or running job names it.
- Two jobs can be in the pipeline at once, each group carrying its own
  parameter set index; the landing ring of 64 burst slots serves every mix
  of streams in issue order, and issue is paced to the lanes.
- A 3x3 motion sum over two line buffers of differences and one of the
  centre row, with the edge repeated at all four borders, and a drain pass
  for the last row.
- Ghost, clipped and high-motion counts in each completion record; an
  8-entry descriptor queue, an 8-entry completion queue, a barrier bit for
  jobs that read an earlier job's output, a level interrupt, and every
  error case of the specification (bad descriptor, full queue, locked set,
  read and write response errors, unmapped register). A job with a read
  error writes an exact raster-order prefix of its output.

The specification is `doc/hdr_interface.rst`, the unit interfaces are in
`doc/hdr_microarchitecture.rst` with design notes per unit in `doc/units/`,
the test plan is `doc/hdr_verification.rst`, the synthesis notes are
`doc/hdr_synthesis.rst`, and the register header is `include/csw_hdr_regs.h`.

### Measured results

Figures from `make test` on commit `153eb7b`, with 12-bit pixels on
1,024 x 256 frames and no write backpressure. Throughput is the frame's
pixels over the cycles from the first read request to the completion
record. All 69 HDR unit and top-level tests pass on that commit. The two
E = 3 rows are from `make test-hdr-measure-e3t` on commit `bc48dff`.

| Measurement | Measured | Target | Test |
|---|---|---|---|
| E = 2 without denoise, 120-cycle read latency, pixels a cycle | 7.837 | 7.2 | `hdr-measure-e2` |
| E = 2 without denoise, 253-cycle read latency, pixels a cycle | 7.690 | 7.2 | `hdr-measure-e2` |
| E = 3 with denoise, 120-cycle read latency, pixels a cycle | 3.183 | 2.9 | `hdr-measure-e3t` |
| E = 3 with denoise, 253-cycle read latency, pixels a cycle | 3.106 | 2.9 | `hdr-measure-e3t` |
| E = 4 with denoise, 253-cycle read latency, pixels a cycle | 2.591 | 2.4 | `hdr-measure-e4t` |
| Completion after the last read beat, E = 1 to 4 with and without denoise, 120-cycle read and write latency, cycles | 306 for each of the eight | 400 | `hdr-measure-latency` |
| Noise deviation after 8 denoised frames over that of one merged frame, 1 raw LSB of noise, gain 4.0 | 0.381 | 0.5 | `hdr-scene-noise` |

The static scene spanning 2^20 stays within the quantization of the
exposures each pixel used plus one LSB of its ideal value
(`hdr-scene-static`, worst pixel at 0.985 of its allowance), and in the
moving scene ghost flags appear only where the object moved inside a blend
range (`hdr-scene-moving`). Every output of these tests is also matched
word for word against the reference model. The 20 mixed jobs of
`hdr-mixed` (E from 1 to 4, with and without denoise, a bad descriptor, a
barrier job) finish in order and exact under random read and write
backpressure, with one completion record each. The review cases H1 to H5
of the plan are covered as `doc/design_review.rst` lists.

Synthesis for ASAP7 at the slow corner, 2,604 ps (`make synth-hdr` on
commit `153eb7b`; details and the earlier
runs in `doc/hdr_synthesis.rst`): worst slack +299.2 ps, 219,426 cells
and 68 `fakeregfile_128x64` macros (32 for the landing ring, 8 for the
difference rows and 28 for the centre row). The first runs missed the
clock in the merge's gain multiply, then in the denoise blend and the
output unit's row base, then in the fetch's slot free logic; each was fixed
in the RTL. The block has not been laid out.

Seed sweep (`make regress-hdr SEEDS=8`, outside CI, on commit `153eb7b`):
all 152 runs of the 19 random, error and reset tests passed over seeds 1
to 8.

Mutants (`make mutants` on commit `153eb7b`): of the block's 30 rows, 26
were caught by their tests, M77 and M81 were proved equivalent by
`mutants/prove.sh`, and M89 and M94 are waived with their reasons in
`mutants/waivers.txt`.

### Known issues

- Coswig-HDR is not yet closed: its tests are not in `make coverage` and no
  coverage gate is set for it, `make formal` has no HDR proofs, and it has
  no layout, gate-level run or equivalence of a synthesized netlist. The
  denoise unit's netlist gave no answer from the equivalence checker within
  900 s in two tries, and SAT proofs of the merge's carry-save multipliers
  against a plain product gave none within 15 minutes; the multipliers rest
  on `hdr-merge-multiply` (200,000 vectors) and the unit and top-level tests.
- The completion bound of the specification (`WIDTH / 8 + 272` cycles after
  the last read beat) is measured for a job alone (`hdr-measure-latency`).
  A job of E = 1 or 2 without denoise right behind a job of E = 4 with
  denoise keeps the earlier job's lag as landing backlog, because the fetch
  paces its issue and not the groups that leave: a run of a testbench copy
  (not in the suite) gave 463 to 472 cycles against 400 for 1,024-pixel
  frames.
- After a job cut by a read error, the next job starts its reads up to
  `W / 8 + 2` cycles late, because the fetch waits out a drain that the cut
  job does not have.
- The noise target of `hdr-scene-noise` is met over the whole frame (0.381
  against 0.5), which is how the test measures it. Taken by region from the
  same run's output, by hand and not by the test, the ratio is 0.49 where
  only the longest exposure is used, 0.46 and 0.37 on the shorter
  exposures, and 0.58 and 0.66 inside the two blend ranges.
- The result FIFO of the denoise unit (12 entries) and the context queue of
  the output unit (7 entries) are not powers of two, so the design read and
  synthesis warn that their read can pass the end of the storage. The
  pointers wrap before it.
- The merge stalls its whole pipeline on one registered enable, which drives
  about 17,000 register enables; the estimate before placement does not
  show the delay of that net.
- The register unit dispatches at most one job every two cycles, as the CCL
  unit does.
- The fetch unit takes `rlast` as the end of a burst and does not check the
  beat count against `arlen`.
- The top-level testbench infers a full landing ring from read issue stalls;
  the fetch checker's cover property sees it directly but the simulator
  does not report cover hits. It checks the retirement edge against the
  last write response only for records that land in an empty completion
  queue, a write racing the lock count at its response edge is not tested,
  and no test reaches the address wrap at 2^40.
- The unit testbenches compute their expected values from the
  specification, but not independently of the design: each was written
  with its unit. The reference model and the top-level tests were written
  by engineers who did not read the RTL.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, one module per file; `large.f` and `small.f` list the HIST builds, `ccl.f` the CCL block, `hdr.f` the HDR block |
| `include/` | register headers for software, `csw_regs.h`, `csw_ccl_regs.h` and `csw_hdr_regs.h` |
| `doc/` | for each block its specification, microarchitecture, verification plan and synthesis notes (the CCL and HDR ones named `ccl_*` and `hdr_*`), unit notes of every block and of the shared modules, the design review of the three plans, and the formal proofs and coverage of HIST and CCL |
| `dv/` | the HIST top-level testbench and reference model (`dv/tb`, `dv/model`), the CCL ones with its mask library and bound checkers (`dv/ccl`), the HDR ones with its scene loader and bound checkers (`dv/hdr`), unit testbenches of every block (`dv/units`), the bus interfaces, register driver and AXI memory model that the top-level testbenches share (`dv/common`), the HIST bound checkers and those of the shared modules (`dv/checkers`), macro models, and the spectral and HDR scene test cases (`dv/tests/cases`) |
| `formal/` | SymbiYosys harnesses and proofs |
| `model/` | protocol models of the private bins and their flushes |
| `mutants/` | deliberate test bugs: the table of one-line faults and the scripts that draw, run and prove them |
| `syn/` | constraints, layout configuration and result summaries |
| `scripts/` | generator of the twiddle table (`python3 scripts/gen_twiddle_rom.py rtl/csw_twiddle_rom.v`, needs mpmath), generator of the HDR test scenes (`python3 scripts/gen_hdr_scenes.py`, needs NumPy), and the open equivalence flow of `make regs-seq-equiv` |
| `tools/` | commands of the simulator, synthesis, router and equivalence checker; see `tools/README.rst` |

## Running

The test command is `make ci`, which `.ci/run` calls. It runs:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both HIST builds, on `csw_ccl` and on `csw_hdr`, and Verible's format check of `rtl/` |
| `make test` | unit and top-level tests of the three blocks (HIST on both builds), with the throughput and latency measurements |
| `make elab` | the synthesis tool reads each HIST build, `csw_ccl` and `csw_hdr` and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | every HIST and CCL test again under Verilator, each block gated on its own line, branch and cover point figures (HDR not yet) |
| `make formal` | SymbiYosys proofs of units of HIST and CCL at small sizes |
| `make mutants` | the deliberate test bugs of `mutants/table.tsv`, 30 a block, each in a copy of the repository against its test, four at once |

`.ci/run` on a clean clone with an empty `HOME` passed on commit `117d4a3`
in 41 minutes on this 8-core machine: 342 tests passed and the one HIST
known issue failed as listed, both HIST and CCL passed their coverage gates
(HIST 98.7% of lines and 99.2% of branches over both builds, CCL 99.7% and
99.8%), all 39 formal tasks passed, and of the 90 mutant rows 78 were
killed, six were proved equivalent and six are waived (two a block). Later
commits change only documents. The present set has not been timed on two
cores. Each coverage build keeps only its binary and log.

Outside CI:

| Target | What it does |
|---|---|
| `make synth` | synthesis of both HIST builds whole, timed at the slow corner |
| `make synth-ccl` | synthesis of the CCL block whole, timed at the slow corner |
| `make synth-hdr` | synthesis of the HDR block whole, timed at the slow corner |
| `make pnr` | layout of the units of both blocks one by one (`make pnr-ccl` for the CCL runs alone), timed at both corners, each routed netlist proved equal to its RTL |
| `make gls` | each HIST build and `csw_ccl` synthesized whole, then top-level tests and a start from unknown state on each netlist (`GLS_BLOCKS=hist` or `ccl` for one block) |
| `make gls-equiv` | the whole synthesized HIST builds and `csw_ccl` proved equal to their RTL |
| `make regs-equiv` | the CCL register unit proved equal to that of the base commit it names by the equivalence checker |
| `make out-equiv` | the CCL output unit proved equal to that of the base commit it names by the equivalence checker |
| `make bins-equiv` | the shared bin unit of both builds proved equal to that of the base commit it names by the equivalence checker |
| `make regs-seq-equiv` | the HIST register unit of both builds proved equal to that of the base commit by the open equivalence flow |
| `make formal-extra` | proofs that do not finish within the time-out of `make formal` |
| `make regress` | the random HIST top-level tests over many seeds (`SEEDS`, `SEED_START`, `REGRESS_TESTS`) |
| `make regress-ccl` | the random and stress CCL tests over many seeds (`SEEDS`, `SEED_START`, `CCL_REGRESS_TESTS`) |
| `make regress-hdr` | the random and error HDR top-level tests over many seeds (`SEEDS`, `SEED_START`, `HDR_REGRESS_TESTS`) |
| `make model` | protocol models of the private bins |
| `make spectral-cases` | rewrites the spectral test cases (needs NumPy) |

The tools behind each target are listed in `tools/README.rst`.
