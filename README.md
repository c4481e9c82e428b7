# Coswig

This repository holds two image-processing blocks of the Coswig family. Each
has its own top, file list, specification, register header and tests, and an
integrator can take either one alone.

| Block | Top | What it does | State |
|---|---|---|---|
| Coswig-HIST | `csw_hist_large`, `csw_hist_small` | histograms, scatter-add and Mapped Real Transform spectra | release 1.0 |
| Coswig-CCL | `csw_ccl` | connected-component labeling and blob statistics | feature complete, not released |

Both run on one clock at a 384 MHz target in ASAP7, with AXI4 masters for
memory and an AXI4-Lite slave and one level interrupt for software. They
share the pixel fetch unit (`csw_fetch`) and the FIFO, skid buffer and RAM
wrappers of `rtl/common`.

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

Figures from `make test` on commit `48518f1` (the `top-<build>-measure`,
`-measure-spectral` and `-measure-direct` tests): 256x256 random 12-bit
pixels on bus-aligned rows, 120-cycle read and write response latency, no
backpressure, registers at reset values. Throughput is pixels over the cycles
from the first to the last pixel beat accepted. Latency runs from the last
pixel beat accepted to the interrupt.

| Measurement | Large | Target | Small | Target |
|---|---|---|---|---|
| Random pixels, 256 (small: 64) private bins, pixels a cycle | 16.00 | 15.5 | 4.00 | 3.8 |
| Flat frame, private path, pixels a cycle | 16.00 | 15.5 | 4.00 | 3.8 |
| Random 8-bit rows 5 bytes off alignment, pixels a cycle | 16.00 | 15.5 | 3.94 | 3.8 |
| Random pixels, 4,096 (small: 1,024) shared bins, pixels a cycle | 12.59 | 10 | 4.00 | 2.5 |
| Private job with a sweep every 4,096 (small: 600) cycles, pixels a cycle | 15.52 | 15.5 | 3.86 | 3.8 |
| Completion latency, private histogram, every private bin dirty, cycles | 347 | 400 | 251 | 400 |
| Completion latency, spectral N 64 with 8 pairs, 8-bit pixels, cycles | 380 | 400 | **453** | 400 |
| Completion latency, direct histogram over every shared bin, cycles | 1,190 | 1,225 | 1,178 | 1,226 |

The 400-cycle limit of the interface specification (Performance) is for a
job with every private entry dirty. A job that writes more output beats is
bounded by the same section at 80 cycles plus its output beats plus the write
response latency, which the last row checks.

Synthesis for ASAP7 at the slow corner, 2,604 ps (`make synth` on commit
`48518f1`, details in `doc/synthesis.rst`):

| Build | Worst slack | Cells | Macros |
|---|---|---|---|
| large | +1,000.8 ps | 237,697 | 80 `fakeregfile_128x64` |
| small | +70.3 ps | 111,456 | 16 `fakeregfile_128x64` |

The small build's worst path is the add stage of a private lane, which
synthesis built there as a chain of full adders. csw_private keeps 805.8 ps
of slack when it is synthesized alone in the small build.

Layout (`make pnr`, details and every figure in `doc/synthesis.rst`) runs
unit by unit, because each build is far past 40,000 cells. Each unit is
synthesized alone with its build's parameters and laid out from one config
and one SDC, timed at the WC and BC corners, and its routed netlist is
proved equal to its RTL. `make pnr` passed on commit `84abbf8`: all 15 runs
(every unit of both builds, with csw_bins of the large build at reduced size)
route with no router violation and no unrouted net, meet setup and hold at
both corners and are proved equal to their RTL. The two csw_private runs
passed again on `48518f1` (`make pnr-csw_private.large` and `.small`), the
only unit that changed after `84abbf8`. The least setup slack is 257.7 ps at
WC (large csw_private, `48518f1`) and the least hold slack 8.5 ps at BC
(csw_bins of 4 banks at the large bank size).

Gate level (`make gls` and `make gls-equiv` on commit `48518f1`): the
`mixed` test (20 jobs on both paths and both modes) passed on both netlists
with the testbench's scoreboard, and both netlists, started from unknown
state, left reset with every control output known and ran a job to its
completion record. Each whole synthesized
build was proved equal to its RTL (large in 193 s, small in 65 s).

Proofs (`make formal` on commit `48518f1`, in the run of `.ci/run`,
described in `doc/formal.rst`): all 25 tasks passed. A task also fails when
its model holds no assertion (or no cover) or fails the Yosys check.
Thirteen are proofs for every state by k-induction, eight are bounded at
depths of 8 to 25 cycles, and four show by cover traces what the bounded
depths reach.

Coverage (`make coverage` on commit `48518f1`, described in
`doc/coverage.rst`): 98.7% of the lines and 99.2% of the branches of `rtl/`
over both builds (large 98.7% and 98.9%, small 98.5% and 97.5%), with no
exclusion. Of the 214 cover points (covergroup bins and cover properties),
210 were hit over both builds, and the four others are cross bins that
cannot occur, waived with their reasons in `dv/coverage/cover_waivers.txt`.

Mutants (`make mutants` on commit `48518f1`): 27 of the 30 deliberate test
bugs were caught by their tests, M13 was proved equivalent to the design by
Yosys's SAT equivalence check of depth 5 (`mutants/prove.sh`), and M16 and
M17 are waived with their reasons in `mutants/waivers.txt`.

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
in `make test` and are reported there, but do not fail it as long as every
error they print holds the text given in that list.

- `top-small-measure-spectral`: the small build's full spectral job (N 64,
  8 pairs, 272 output words on the 64-bit bus) completes 453 cycles after its
  last pixel beat, against the 400 cycles that the test holds it to. Its 272
  write beats and the 120-cycle write response alone take 392 cycles. It
  meets the specification's bound for a job of that many beats (472). The
  large build takes 380.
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
- Whole-design synthesis of the small build has little margin, and its
  result moves by about 100 ps from one build to the next. It missed the
  clock by 71.2 ps on commit `84abbf8` (`make synth` failed) and meets it by
  70.3 ps on `48518f1`, with the worst paths in adds that synthesis built
  there as chains of full adders. Each unit alone has 770 ps of slack or
  more. Layout runs unit by unit, so no whole-design path is timed after
  placement.
- The completion bound of direct jobs holds for a job alone in the block
  with no write backpressure. Its 80-cycle allowance has little margin: a
  probe of 42 direct spectral jobs in the small build (a variant of
  `measure-direct`, run once on commit `914bed9` and not in the suite) took
  at most 69 cycles over the output beats and write latency.
- The BC hold slack of every layout run is positive but under the 20 ps
  margin that the hold repair aims for (8.5 to 19.3 ps, `make pnr`, commits
  `84abbf8` and `48518f1`).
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
two blocks share only the pixel fetch (`csw_fetch`) and the FIFO, skid and
RAM wrappers of `rtl/common`.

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

### Status

The block is feature complete and not yet released: every unit of the plan
is in RTL, wired into `csw_ccl` and tested at the top level, and `VERSION`
reads `0x00000001`. CI runs its lint, tests, design read and its 30 mutant
rows. Its line and branch coverage and its formal proofs are not yet part of
CI, and it has not been laid out, simulated at gate level or proved equal to
a netlist.

### Measured results

Figures from `make test` on commit `db1fe49`, with a 120-cycle read and write
response latency and no backpressure. Throughput is the ROI's pixels over the
cycles from the first read address handshake to the retirement of the job.
Completion latency runs from the last pixel beat accepted to the interrupt.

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
`db1fe49`, details and each unit alone in `doc/ccl_synthesis.rst`): worst
slack +493.6 ps, 79,497 cells and 98 macros (96 `fakeregfile_128x64`, 2
`fakeram7_2048x39` for the run buffer). The worst paths are the statistics
unit's record RAM address, which drives 48 macros.

Mutants (`make mutants` in the run of `.ci/run` on commit `04cfe40`): of the
CCL block's 30 rows, 25 were caught by their tests, M36, M50 and M60 were
proved equivalent by `mutants/prove.sh`, and M53 and M55 are waived with
their reasons in `mutants/waivers.txt`.

### Known issues

- `make coverage` does not run the CCL tests yet, so CI checks no line,
  branch or cover point figure of the CCL RTL. One run by hand of every CCL
  test through the same Verilator flow, on commit `c18f5d4`, reached 99.7% of
  the lines and 99.8% of the branches of the CCL RTL, and left 12 of 235
  cover points unhit, each explained in `doc/ccl_verification.rst`.
- There are no formal proofs of the CCL units (`make formal` holds none).
- The CCL block has not been laid out (`make pnr` has no CCL run), simulated
  at gate level or proved equal to a netlist. The statistics record address
  drives 48 macros from one register, and only layout will show its timing
  after buffering.
- The per-row cycle bound of the walk is checked in the union-find testbench
  at its ports; the top-level tests check only the whole job's throughput.
- `irq` is a level, so records that retire close together share one rise of
  it. `ccl-mixed` checks that every record is reached through the interrupt,
  and not that each job has a rise of its own.
- Write bursts group the records that are waiting, 1 to 4 of them. A
  capacity that cuts a job's records short in the middle of what could have
  been one burst is reached only by chance in `ccl-filter`.
- The statistics record RAM is not cleared. A record is right because the
  walk always sends a label's first command as a fresh commit, which the
  union-find and top-level tests check through the records only.
- The cover properties of the walk for a stack top still being fetched and
  for an allocation waiting for a label on its way through the free FIFO were
  never hit in a probe over every CCL test: the stack refill and the free
  FIFO's bypass keep up in every case tried.
- The top-level checker binds to three internal names of the walk and label
  units (`marker_push`, `final_go`, `live_reg`).
- The register slave and its byte merge repeat the logic of Coswig-HIST's
  `csw_regs`, and the CCL top-level testbench repeats its register driver,
  because each block is built without the other's files; a shared slave in
  `rtl/common` would serve both.
- The run extraction was tested with 16 lanes only, the shipped value, and
  `csw_ccl_out` supports only the 256-bit bus.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, one module per file; `large.f` and `small.f` list the HIST builds, `ccl.f` the CCL block |
| `include/` | register headers for software, `csw_regs.h` and `csw_ccl_regs.h` |
| `doc/` | for each block its specification, microarchitecture, verification plan and synthesis notes (the CCL ones named `ccl_*`), unit notes of both, the design review of both plans, and the HIST formal proofs and coverage |
| `dv/` | the HIST top-level testbench and reference model (`dv/tb`, `dv/model`), the CCL ones with its mask library and bound checkers (`dv/ccl`), unit testbenches of both (`dv/units`), the bus interfaces and register driver both top-level testbenches share (`dv/common`), the HIST bound checkers and the shared FIFO and skid checkers (`dv/checkers`), macro models, spectral test cases and their generator |
| `formal/` | SymbiYosys harnesses and proofs |
| `model/` | protocol models of the private bins and their flushes |
| `mutants/` | deliberate test bugs: the table of one-line faults and the scripts that draw, run and prove them |
| `syn/` | constraints, layout configuration and result summaries |
| `scripts/` | generator of the twiddle table (`python3 scripts/gen_twiddle_rom.py rtl/csw_twiddle_rom.v`, needs mpmath) |
| `tools/` | commands of the simulator, synthesis, router and equivalence checker; see `tools/README.rst` |

## Running

The test command is `make ci`, which `.ci/run` calls. It runs:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both HIST builds and on `csw_ccl`, and Verible's format check of `rtl/` |
| `make test` | unit and top-level tests of both blocks (HIST on both builds), with the throughput and latency measurements |
| `make elab` | the synthesis tool reads each HIST build and `csw_ccl` and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | every HIST test again under Verilator, line and branch coverage of the HIST RTL |
| `make formal` | SymbiYosys proofs of HIST units at small sizes |
| `make mutants` | the 60 deliberate test bugs, 30 a block, each in a copy of the repository against its test |

`.ci/run` on a clean clone with an empty `HOME` passed in 21 minutes on this
8-core machine, on commit `50484eb` (and in 19 minutes on `04cfe40`), with
both blocks: 255 tests passed and
the one HIST known issue failed as listed, and every one of the 60 mutant
rows was killed, proved equivalent or waived. Before the CCL block, the run
took 22 minutes on commit `48518f1`, and 52 minutes pinned to two cores
(`taskset`) on commit `9137673` with other jobs on the machine; the CCL
block's share has not been timed on two cores. Each coverage build keeps
only its binary and log, and the build folder stayed under 0.5 GB on
`48518f1`.

Outside CI:

| Target | What it does |
|---|---|
| `make synth` | synthesis of both HIST builds whole, timed at the slow corner |
| `make synth-ccl` | synthesis of the CCL block whole, timed at the slow corner |
| `make pnr` | layout of the HIST units one by one, timed at both corners, each routed netlist proved equal to its RTL |
| `make gls` | each HIST build synthesized whole, then a top-level test and a start from unknown state on the netlist |
| `make gls-equiv` | the whole synthesized HIST builds proved equal to their RTL |
| `make formal-extra` | proofs that do not finish within the time-out of `make formal` |
| `make regress` | the random HIST top-level tests over many seeds (`SEEDS`, `SEED_START`, `REGRESS_TESTS`) |
| `make regress-ccl` | the random and stress CCL tests over many seeds (`SEEDS`, `SEED_START`, `CCL_REGRESS_TESTS`) |
| `make model` | protocol models of the private bins |
| `make spectral-cases` | rewrites the spectral test cases (needs NumPy) |

The tools behind each target are listed in `tools/README.rst`.
