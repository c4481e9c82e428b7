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
| `scripts/` | generator of the twiddle table |
| `tools/` | commands of the simulator, synthesis, router and equivalence checker; see `tools/README.rst` |

## Running

The test command is `make ci`, which `.ci/run` calls. It runs:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit and top-level tests on both builds, with the throughput and latency measurements |
| `make elab` | the synthesis tool reads each build and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | every test again under Verilator, line and branch coverage of `rtl/` |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | the 30 deliberate test bugs, each in a copy of the repository against its test |

Outside CI: `make synth` (synthesis and slow-corner timing), `make pnr`
(unit-by-unit layout), `make model` (protocol models) and
`make spectral-cases` (rewrites the spectral test cases). The tools behind
each target are listed in `tools/README.rst`.

## Measured results

Figures from `make test` (the `top-<build>-measure` and
`top-<build>-measure-spectral` tests): 256x256 random 12-bit pixels on
bus-aligned rows, 120-cycle read and write response latency, no
backpressure, registers at reset values. Throughput is pixels over the cycles
from the first to the last pixel beat accepted. Latency runs from the last
pixel beat accepted to the interrupt, with every private bin dirty.

| Measurement | Large | Target | Small | Target |
|---|---|---|---|---|
| Random pixels, 256 (small: 64) private bins, pixels a cycle | 16.00 | 15.5 | 4.00 | 3.8 |
| Flat frame, private path, pixels a cycle | 16.00 | 15.5 | 4.00 | 3.8 |
| Random 8-bit rows 5 bytes off alignment, pixels a cycle | 16.00 | 15.5 | 3.94 | 3.8 |
| Random pixels, 4,096 (small: 1,024) shared bins, pixels a cycle | 12.59 | 10 | 4.00 | 2.5 |
| Private job with a sweep every 4,096 (small: 600) cycles, pixels a cycle | 15.52 | 15.5 | 3.86 | 3.8 |
| Completion latency, private histogram, cycles | 347 | 400 | 251 | 400 |
| Completion latency, spectral N 64 with 8 pairs, 8-bit pixels, cycles | 380 | 400 | **453** | 400 |

Synthesis for ASAP7 at the slow corner, 2,604 ps (`make synth`, details in
`doc/synthesis.rst`):

| Build | Worst slack | Cells | Macros |
|---|---|---|---|
| large | +955.8 ps | 234,031 | 80 `fakeregfile_128x64` |
| small | +132.0 ps | 111,122 | 16 `fakeregfile_128x64` |

Coverage and proofs are described in `doc/coverage.rst` and
`doc/formal.rst`; the last `make coverage` gave 98.3% of lines and 99.6% of branches of
`rtl/` over both builds, with no exclusion.

## Known issues

Each item names its test or run. Tests listed in `dv/known_issues.txt` run
in `make test` and are reported there, but do not fail it.

- `top-small-measure-spectral`: the small build's full spectral job (N 64,
  8 pairs, 272 output words on the 64-bit bus) completes 453 cycles after its
  last pixel beat, against 400. Its 272 write beats and the 120-cycle write
  response alone take 392 cycles. The large build takes 380.
- `make formal`: the conservation proofs are bounded, not complete. The
  private bin account is proved at the marker to depth 14 (about nine cycles
  of traffic after reset and the clear), the conflict total to depth 8 and
  the shared bins to depth 19. The conflict unit's stage balances and its
  marker and set order are proved unbounded by induction. The per-cycle
  private account and the conflict queue account do not finish and are kept
  outside the target (`make formal-extra`, where they fail by time-out).
- `make pnr`: the layout runs unit by unit, because each build is far past
  40,000 cells. csw_bins is signed off at reduced size, the bank alone at the
  large size and a unit of 4 banks of the large size. The full large unit
  leaves 1,724 router violations at the register file pin edges
  (`make pnr-csw_bins.large`, commit `f779fdb`) and is left out of
  `make pnr`. Every other unit of both builds routes clean, meets setup
  and hold at WC and BC and is proved equal to its RTL, except the large
  csw_private, where the router leaves 20 violations at the register file
  pin edges (`make pnr`, commit `305889f`). With its files facing in pairs
  it routed clean, but missed hold at BC by 9.13 ps before the second hold
  repair was added. `doc/synthesis.rst` gives every run.
- Not yet run: a gate-level simulation of a synthesized netlist (one
  top-level test, and leaving reset from unknown state with every control
  output known), and an equivalence proof of the whole synthesized builds.
  The routed units listed in `doc/synthesis.rst` were proved equal to their
  RTL.
- The protocol model of the private pipeline (`make model`) uses weights of
  +1 and at most two pixel beats a job to stay within five minutes; its header
  lists what it leaves out.
- Merges, bank conflicts and flush races are counted by bound cover modules
  in the simulator's runs; the three conflict points that need a full bank
  queue at the top level (a lane held, `bank_ready` low with entries waiting,
  a marker waiting for room) are hit only in the conflict unit tests.
