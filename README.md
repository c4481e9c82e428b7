# Coswig-HIST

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

## Builds

| Build | Top | Lanes | Bus | Shared bins | Banks | Private bins per lane |
|---|---|---|---|---|---|---|
| large | `csw_hist_large` | 16 | 256 bits | 4,096 in two sets | 16 | 256 |
| small | `csw_hist_small` | 4 | 64 bits | 1,024 in two sets | 8 | 64 |

One clock (384 MHz target in ASAP7) and one synchronous active-low reset.

## Features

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

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, one module per file; `large.f` and `small.f` list each build |
| `include/` | register header for software |
| `doc/` | specification, microarchitecture, unit notes, verification plan, design review, formal proofs, coverage, synthesis |
| `dv/` | top-level testbench and reference model, unit testbenches, bound checkers, macro model, spectral test cases and their generator |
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
| `make lint` | Verilator `-Wall` and slang on both builds, and Verible's format check of `rtl/` |
| `make test` | unit and top-level tests on both builds, with the throughput and latency measurements |
| `make elab` | the synthesis tool reads each build and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | every test again under Verilator, line and branch coverage of `rtl/` |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | the 30 deliberate test bugs, each in a copy of the repository against its test |

`.ci/run` on a clean clone with an empty `HOME` took 21 minutes (1,256 s) on this
8-core machine, on commit `5444cb6`, while layout and gate-level runs
shared the machine.

Outside CI:

| Target | What it does |
|---|---|
| `make synth` | synthesis of both builds whole, timed at the slow corner |
| `make pnr` | layout unit by unit, timed at both corners, each routed netlist proved equal to its RTL |
| `make gls` | each build synthesized whole, then a top-level test and a start from unknown state on the netlist |
| `make gls-equiv` | the whole synthesized builds proved equal to their RTL |
| `make formal-extra` | proofs that do not finish within the time-out of `make formal` |
| `make model` | protocol models of the private bins |
| `make spectral-cases` | rewrites the spectral test cases (needs NumPy) |

The tools behind each target are listed in `tools/README.rst`.

## Measured results

Figures from `make test` on commit `5444cb6` (the `top-<build>-measure`,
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
job with every private entry dirty. A job that writes more output beats is bounded by the interface
specification (Performance) at 80 cycles plus its output beats plus the
write response latency, which the last row checks.

Synthesis for ASAP7 at the slow corner, 2,604 ps (`make synth` on commit
`cd81442`, details in `doc/synthesis.rst`):

| Build | Worst slack | Cells | Macros |
|---|---|---|---|
| large | +892.5 ps | 236,802 | 80 `fakeregfile_128x64` |
| small | +16.3 ps | 111,218 | 16 `fakeregfile_128x64` |

The small build's worst path is the side-bin accumulate of csw_bins, which
keeps 1,314.6 ps of slack when the unit is synthesized alone
(`doc/synthesis.rst` gives both runs).

Layout (`make pnr`, details and every figure in `doc/synthesis.rst`) runs
unit by unit, because each build is far past 40,000 cells. Each unit is
synthesized alone with its build's parameters and laid out from one config
and one SDC, timed at the WC and BC corners, and its routed netlist is
proved equal to its RTL. `make pnr` passed on commit `9b7a6eb`: all 15 runs
(every unit of both builds, with csw_bins of the large build at reduced size)
route with no router violation and no unrouted net, meet setup and hold at
both corners and are proved equal to their RTL. The least setup slack is
251.0 ps at WC (large csw_private) and the least hold slack 8.5 ps at BC
(csw_bins).

Gate level (`make gls` and `make gls-equiv` on commit `cd81442`): the `mixed` test (20 jobs on both paths and
both modes) passed on both netlists with the testbench's scoreboard, and
both netlists, started from unknown state, left reset with every control
output known and ran a job to its completion record. Each whole synthesized
build was proved equal to its RTL (large in 219 s, small in 75 s).

Proofs (`make formal` on commit `5444cb6`, described in `doc/formal.rst`):
all 25 tasks passed in about two minutes on 8 cores. Thirteen are proofs
for every state by k-induction, eight are bounded at depths of 8 to 25
cycles, and four show by cover traces what the bounded depths reach.

Coverage (`make coverage` on commit `5444cb6`, described in
`doc/coverage.rst`): 98.7% of the lines and 99.1% of the
branches of `rtl/` over both builds (large 98.7% and 98.7%, small 98.5% and
97.4%), with no exclusion. 169 of 173 covergroup bins and 77 of 90 cover
properties were hit.

Mutants (`make mutants` on commit `5444cb6`): 27 of the 30 deliberate test bugs were caught
by their tests, M13 was proved equivalent to the design by Yosys's SAT equivalence check of
depth 5 (`mutants/prove.sh`), and M16 and M17 are
waived with their reasons in `mutants/waivers.txt`.

## Release 1.0

Release 1.0 is the first release of the block. The `VERSION` register reads
`0x00010000` (major 1, minor 0). It contains every feature of the
specification in both builds: histograms on the private and direct paths with
tiles and side bins, spectral jobs with the combine step, two bin sets, the
descriptor and completion queues, the interrupt, and every error case of the
specification. No data corruption or hang is known. The items below are
missed targets, limits of the proofs and layouts at reduced size, and each
names its test or run.

Checks that were not run for this release:

- a gate-level simulation with timing (the netlist runs use zero delays and
  no timing annotation), and the bound RTL checkers on the netlist;
- a layout of either build whole, and of the full large csw_bins (see below);
- design rule and layout-versus-schematic checks beyond the router's own
  (the ASAP7 flow has no sign-off deck here), power and IR-drop analysis,
  and scan insertion.

## Known issues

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
  `f779fdb` and `9b7a6eb`), after two placement changes that brought it
  down from 2,436.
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
- The small build's whole-design synthesis meets the clock by 16.3 ps
  (`make synth`, commit `cd81442`), on the side-bin accumulate of csw_bins:
  a 49-bit add and clamp in one cycle, which synthesis built there as a
  ripple adder. Synthesized alone, csw_bins has 1,314.6 ps of slack or
  more on every path. Layout runs unit by unit, so the whole-design form of
  this path is never timed after placement.
- The completion bound of direct jobs holds for a job alone in the block
  with no write backpressure. Its 80-cycle allowance has little margin: a
  probe of 42 direct spectral jobs in the small build (a variant of
  `measure-direct`, run once on commit `914bed9` and not in the suite) took
  at most 69 cycles over the output beats and write latency.
