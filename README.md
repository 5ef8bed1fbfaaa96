# Neath-CPR

Neath-CPR is a feedforward carrier phase recovery engine for a dual-polarization
coherent optical receiver. It takes 128 symbols per clock per polarization,
estimates the carrier phase of every symbol by blind phase search over 32 test
phases with a Euclidean or polar MAP (pMAP) metric, removes a residual
frequency offset with a second-order tracking loop, and derotates, slices and
differentially decodes the symbols. Every setting can be changed in operation
by a commit on APB4 that applies at one symbol index and never mixes two
configurations in one symbol. The algorithm follows "Improved Linewidth
Tolerant Carrier Phase Recovery Based on Polar MAP Metric Estimate" (Sales,
Faruk and Savory), Sections 2 to 4.

```
             +------------------------------ symbol FIFO ------------------------------+
             |                                                                         v
 i_x_sym --> nc_polar --> nc_fot --> nc_metric --> nc_window --> nc_unwrap ------> nc_out --> o_x_sym, o_x_dec,
 i_x_valid   CORDIC       NCO        5 rings x     2N+1 sum,     pi/2 unwrap,      derotate,  o_x_phase, o_x_epoch
             magnitude,   derotate   32 phases     argmin        slips             slice,
             angle          ^                                      |               decode
                            +------------- beat advance -----------+
 (the same datapath again for the y polarization)

 APB4 <--> nc_csr: staging registers, two banks, commit sequencer, epochs, counters
```

## Features

- 128 lanes per polarization at 480 MHz (61.44 GBd per polarization), two
  polarizations, one clock and one synchronous active-low reset.
- QPSK, 16-, 64- and 256-QAM, Euclidean or pMAP metric with an 8-segment
  piecewise-linear weight, window half-length N from 0 to 15, 32 test phases.
- Polar-domain metric cells with five candidate rings per symbol, ring
  thresholds and radii programmable. Each cell squares the product of a
  6-bit root of the ring's weight, taken once per lane from a table, and the
  angle distance to the nearest point.
- Residual frequency tracking up to 200 MHz at 61.44 GBd, updated by beat
  index so that the output never depends on where valid gaps fall.
- Log-depth quarter-turn unwrap with slip events and counters, differential
  quadrant decoding that confines a slip to two decisions.
- Live reconfiguration through two register banks, with an epoch tag on every
  output beat and windows truncated at every commit.
- Fixed latency of 44 cycles at 100% valid, no stall.

The output has no backpressure. A beat is delivered when it is ready and the
receiver must take it. The input has no ready signal, and gaps in the input
valid are absorbed. A beat leaves the window unit only once the next valid
beat has arrived, so the last beat before the input stops stays inside the
block until more valid beats arrive or the block is reset.

Ports and registers are in `doc/interface.rst`, the bit-exact arithmetic of
every unit in `doc/specification.rst`, the review of the plan in
`doc/design_review.rst`, the test plan and its cover points in
`doc/testplan.rst` and the sign-off checks in `doc/signoff.rst`. The C
register header is `sw/nc_regs.h`.

## Release

This is release 1.0. The block has every feature of its requirements. It
passes lint, elaboration, the tests, coverage, the formal proofs and the
mutants in CI, and full-size synthesis (`make synth`), layout (`make pnr`),
equivalence of the routed netlists (`make equiv`) and the gate-level runs
(`make gls`) outside it, with the results below. The known issues at the end
are aims and limits of the checks that remain open. None of them loses,
duplicates or corrupts data or hangs the block.

## Building and testing

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 128-lane and 8-lane builds |
| `make elab` | elaboration with chip rules: no latch, loop, undriven or multiply driven net |
| `make test` | unit, top-level and model tests, fixed seeds, assertions on |
| `make sweep` | SNR penalty of the fixed-point model against the floating-point BPS |
| `make coverage`, `make formal`, `make mutants` | sign-off checks, see `doc/signoff.rst` |
| `make synth` | full-size synthesis at the slow ASAP7 corner, unit by unit |
| `make pnr` | layout at 8 lanes, unit by unit from one configuration and SDC, one report row per unit |
| `make equiv` | equivalence of each unit's routed netlist with its RTL (`make equiv-UNIT` for one) |
| `make gls` | the synthesized 8-lane top in a gate-level testbench, from X and against the model |

CI runs `bash .ci/run`, which installs the Python packages and runs
`make lint elab test coverage formal mutants`. `make synth`, `make pnr`,
`make equiv` and `make gls` run outside CI. The tools behind these targets,
their versions and the simulator modes are described in `tools/README.rst`,
and the sign-off checks in `doc/signoff.rst`.

## Measured results

Each figure names the make target that measured it. The SNR figures are Es/N0
at a BER of 10^-2 with 2x10^5 symbols per point, N = 5 and B = 32.

| quantity | target | measured | make target |
|---|---|---|---|
| latency at 100% valid, every format, metric and N | at most 48 cycles | 44 cycles (45 at 8 lanes) | `make test` |
| output beats per valid input beat, in order | exactly one | exactly one in every test | `make test` |
| fixed-point penalty, 16-QAM, dvTs 5e-4, Euclidean / pMAP | within 0.3 dB | -0.02 / +0.04 dB | `make sweep` |
| fixed-point penalty, 64-QAM, dvTs 1.5e-4, Euclidean / pMAP | within 0.3 dB | -0.00 / +0.03 dB | `make sweep` |
| fixed-point penalty, 256-QAM, dvTs 3.9e-5, Euclidean / pMAP | printed only | +0.35 / +0.23 dB | `make sweep` |
| pMAP gain over Euclidean, floating point, 16- / 64- / 256-QAM | printed only | 0.10 / 0.17 / 0.33 dB | `make sweep` |
| random commits under 16-QAM traffic, 128 lanes | over 50, no loss, no mixing | 52 commits, 7,828 beats bit-exact per epoch | `make test` |
| decisions correct after a format switch | within 64 symbols | from the switch symbol | `make test` |
| use case 1, 16-QAM stream with gaps, 128 lanes | bit-exact | 3,072 beats per polarization | `make test` |
| pull-in of +-200 MHz, 128 lanes, reset gains / largest gains | none set | 296 to 339 / 286 to 294 beats | `make test` |
| phase error after lock, every offset and ramp test | none set | 1.37 to 1.46 degrees rms, no slip | `make test` |

Full-size synthesis at the slow ASAP7 corner and 480 MHz runs unit by unit,
because the whole top does not fit the machine (`make synth`). Slack is the
synthesis tool's layout estimate. The metric's cell module is built once at
128 lanes, and the paths across the borders of its lane and cell modules are
timed in a second build at 16 lanes. Every net that enters a lane comes from a
settings copy of its own group of 16 lanes, and every net that enters a cell
comes from its own lane, so the 16-lane build times the same border paths as
the 128-lane block.

| unit | instances | cells | registers | macros | slack (ps) |
|---|---|---|---|---|---|
| nc_csr | 1 | 12,365 | 3,597 | 0 | +19 |
| nc_polar | 2 | 173,535 | 31,053 | 0 | +8 |
| nc_fot | 2 | 20,114 | 6,391 | 0 | 0 |
| nc_metric | 2 | 10,962,686 | 1,054,788 | 0 | +7 |
| nc_metric, 16 lanes (border paths) | - | 1,388,062 | 136,038 | 0 | +11 |
| nc_window | 2 | 2,560,330 | 570,576 | 0 | +4 |
| nc_unwrap | 2 | 16,883 | 4,566 | 0 | +249 |
| nc_out | 2 | 414,280 | 51,153 | 36 | +119 |
| block (without the top's port registers) | | 28,308,021 | 3,440,651 | 72 | |

One metric cell is 2,205 cells and one lane about 14,500, so the 4,096 cells
of a polarization make up 82% of its metric.

Sign-off checks, described in `doc/signoff.rst`, run at 8 lanes: line and
branch coverage of 100% and 100% over all RTL files and all 80 cover points
of the test plan hit (`make coverage`), four k-induction proofs with their
cover checks (`make formal`), and 30 mutants of which 25 are killed, 4 proved
equivalent and 1 waived (`make mutants`).

### Layout, equivalence and gate level

The 8-lane top is 2,088,534 cells after synthesis (`make gls`), far beyond
what the layout flow can place on the project's machines, so `make pnr` lays
the block out unit by unit at 8 lanes on ASAP7 from `syn/config.mk` and
`syn/nc_top.sdc`. The metric is laid out as its lane and its cell, which make
up all of it. Every unit routes with no DRC violation, the design rule check
of every final layout finds nothing, and every unit meets setup and hold at
both corners at 480 MHz (`make pnr`, 3 cores, about 25 minutes in all). Slack
is in ps, and cells include the clock tree, buffers and taps.

| unit | cells | area (um2) | utilization | WC setup | WC hold | BC setup | BC hold | DRC | final check | unrouted |
|---|---|---|---|---|---|---|---|---|---|---|
| nc_csr | 16,082 | 1,958.1 | 52.4% | +171.00 | +44.40 | +984.40 | +22.61 | 0 | 0 | 0 |
| nc_polar | 12,530 | 1,596.0 | 47.7% | +373.54 | +51.53 | +1,020.25 | +17.94 | 0 | 0 | 0 |
| nc_fot | 4,963 | 679.7 | 50.7% | +265.47 | +48.06 | +924.56 | +4.17 | 0 | 0 | 0 |
| nc_metric_cell | 2,655 | 265.9 | 51.3% | +437.60 | +57.91 | +1,021.60 | +10.06 | 0 | 0 | 0 |
| nc_metric_lane | 17,831 | 1,991.1 | 51.4% | +481.49 | +34.80 | +1,066.78 | +16.07 | 0 | 0 | 0 |
| nc_window | 379,465 | 49,309.6 | 61.7% | +700.51 | +39.67 | +1,143.05 | +11.70 | 0 | 0 | 0 |
| nc_unwrap | 1,826 | 212.7 | 21.1% | +1,144.70 | +49.80 | +1,326.23 | +6.53 | 0 | 0 | 0 |
| nc_out (3 macros) | 38,236 | 4,877.7 | 51.8% | +552.88 | +60.37 | +1,191.15 | +24.38 | 0 | 0 | 0 |

The ports are timed against a virtual clock whose insertion each unit's
settings give, near its own clock tree (`doc/signoff.rst`). The table gives
that figure, the tree's earliest and latest register at each corner, and the
hold buffers on paths from the inputs and to the outputs (`make pnr`). With
150 ps for every unit, the same flow had put 3,588 hold buffers at the
outputs of `nc_csr`, 812 at the ports of `nc_polar`, 714 at the outputs of
`nc_metric_lane` and 33,862 at the inputs of `nc_window`.

| unit | port clock (ps) | tree at WC (ps) | tree at BC (ps) | hold buffers | at inputs | at outputs |
|---|---|---|---|---|---|---|
| nc_csr | 70 | 150 to 176 | 79 to 92 | 174 | 173 | 0 |
| nc_polar | 85 | 121 to 146 | 66 to 76 | 17 | 17 | 0 |
| nc_fot | 97 | 78 to 100 | 49 to 65 | 0 | 0 | 0 |
| nc_metric_cell | 78 | 72 to 83 | 38 to 42 | 0 | 0 | 0 |
| nc_metric_lane | 70 | 131 to 157 | 70 to 82 | 163 | 163 | 0 |
| nc_window | 150 | 341 to 400 | 191 to 235 | 33,862 | 33,311 | 0 |
| nc_unwrap | 150 | 131 to 154 | 68 to 77 | 242 | 0 | 242 |
| nc_out | 150 | 117 to 205 | 68 to 117 | 4,403 | 1,419 | 620 |

`make equiv` proved the routed netlist of every unit equal to its RTL at
8 lanes, with the macros of `nc_out` compared at their pins and no x of the
RTL taken as a free value (4 minutes in all on 3 threads).

| unit | cells | result | seconds |
|---|---|---|---|
| nc_csr | 15,402 | equal | 10 |
| nc_polar | 11,886 | equal | 13 |
| nc_fot | 4,625 | equal | 6 |
| nc_metric_cell | 2,487 | equal | 4 |
| nc_metric_lane | 17,139 | equal | 12 |
| nc_window | 352,552 | equal | 125 |
| nc_unwrap | 1,298 | equal | 2 |
| nc_out | 36,796 | equal | 55 |

`make gls` ran the synthesized 8-lane top from X in the four-state simulator
with the kit's cell models (4 minutes in all, 3.4 GB). Every control output
was known in each of the 660 cycles after reset, all 105 registers read back
to back from the first cycle after reset returned their reset values, and a
16-QAM stream with gaps and one commit to pMAP came out bit-exact to the
model (380 beats, epochs 0 and 1 on both polarizations).

## Known issues

| issue | reason |
|---|---|
| No whole polarization has been synthesized, and the metric's border paths are timed at 16 lanes only | The flat 128-lane metric does not fit in memory. The 16-lane build has the same fanout on every net that crosses a lane or cell border as the 128-lane block. |
| The metric is 10.96 million cells per polarization (`make synth`), above the aim of half its former 19.3 million (9.7 million) | Two sizings were synthesized: the root form at the first word lengths (8-bit table root, 2 fractional bits of `a`) gave 13.0 million, and the swept word lengths gave 10.85 million with one fractional bit of `a` and 10.96 million with the integer `a` that is built. A coarser angle distance on top of them measured +0.24 dB for 256-QAM in pMAP, above its former +0.23 dB, and a 10-bit metric, which would change the reset bank, was only screened at 5x10^4 symbols. The cells are 82% of the metric. |
| The block is 28.3 million cells, above the planned 5 to 15 million | The metric array is 21.9 million of it. |
| 256-QAM misses 0.3 dB against the floating-point BPS in the Euclidean metric (+0.35 dB, pMAP +0.23 dB) | Five candidate rings are kept for area. Seven would give -0.01 dB (Euclidean) and +0.10 dB (pMAP). The requirement's 0.3 dB applies to 16- and 64-QAM, which hold it. |
| CI takes 66 minutes on two cores, above the 60 asked there, and 35 minutes on six, above the aims of ten minutes for lint, elab and test and half an hour for all six targets | On a clean clone, `.ci/run` passed in 3,987 s restricted to two cores (lint 240 s beside the others, elab 8, test 2,293, coverage 1,060, formal 87, mutants 539), and in 2,089 s on the other six cores of the machine at the same time (lint 174, elab 6, test 1,100, coverage 737, formal 46, mutants 200). No eight-core run was made after the changes. The same two cores took 4,667 s before this round (mutants 1,054 s) and about 2.6 hours before the models were shared. Nearly all of the test time is the simulator: a compiled model with concurrent assertions under cocotb runs in a slower form, about 60 times slower than without them (`tools/README.rst`), and the tests keep their assertions. Replaying each test's recorded inputs in a testbench without cocotb, with the assertions on, would keep the faster form. It has not been built. |
| Coverage is measured at 8 lanes only | A 128-lane Verilator build of the top does not finish on a 24 GB machine. The lines and branches are the same at both sizes. |
| The random-commit test counts slips far from a switch instead of failing on them | At 20 dB, epochs drawn with N = 3 and pMAP slip on their own (6 in 52 commits, also in the model with no commit). Slips within 159 symbols of a switch fail the test. |
| OpenROAD's own design rule check, run on the final layouts as DEF, reports 503 items in seven units where the flow's check of the same layouts reports none | Corner spacing items on M2 and M3 (129) come from its reading of the corner rule as the larger axis gap, and the min-width items (3) are routing patches that overlap a wider wire end, so neither is a violation (`doc/signoff.rst`). Corner spacing items on M4 and M6 (6) and end-of-line, keep-out and spacing items on M1 to M4 (365, nearly all between shapes of one net) have not been explained, although the platform's KLayout deck flags none of the places of OpenROAD's items in `nc_fot`. `nc_window` was not checked this way, because the machine ran out of memory when the check had reached 11 GB. |
| The platform's KLayout deck, run on `nc_fot` alone, flags 82 items of M4 and M5 tip-to-tip and parallel-run rules (M4.S.3, M4.S.5, M5.S.5) and items within the standard cells | The LEF that the router follows does not carry these rules, and the deck is not part of `make pnr` (29 minutes on one core for `nc_fot`). The items have not been analysed. |
| `nc_window` keeps the 150 ps port clock and 33,311 input hold buffers, about 5% of its area (`make pnr`) | Its clock tree comes out at 360 to 417 ps at WC and 197 to 239 ps at BC, further apart than the port budgets allow for with one port clock figure. Two figures near its own tree were laid out and both missed hold at BC on the tag outputs: 270 ps by 9.9 ps (9,989 input hold buffers) and 320 ps by 36.7 ps (3,315). The flow's own option that makes the port clock follow the tree at each corner has not been tried. |
| `nc_unwrap` keeps the 150 ps port clock and 242 output hold buffers (`make pnr`) | At 96 ps, about its own tree at WC, the outputs missed hold at BC by 1.7 ps, because the tree comes out at 43 to 51 ps there and the outputs leave straight from registers. A figure between the two has not been run. |
| `nc_csr`, `nc_metric_lane` and `nc_polar` keep 173, 163 and 17 hold buffers at their inputs, and `nc_out` 2,039 at its ports (`make pnr`) | The figures of the first three lie below the trees that came out at WC, and figures nearer those trees have not been run. The tree of `nc_out` spans 117 to 205 ps at WC, so no figure suits both its early and late registers, and it keeps 150 ps. |
| The CORDIC keeps two fractional bits, and its angle error grows to about 30 counts below a magnitude of 40 | It matters only for the inner rings of 256-QAM, and the 256-QAM figures above include it. |

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog, one module per file, file list `nc_top.f` |
| `dv/model/` | Python model: channel, floating-point BPS, bit-exact fixed-point twin, SNR sweep |
| `dv/tests/` | cocotb testbenches, unit (`unit/`) and top level (`top/`) |
| `dv/formal/`, `dv/mutants/`, `dv/coverage/` | sign-off harnesses and tables |
| `doc/` | specification, interface, design review, sign-off |
| `syn/` | SDC and layout settings |
| `sw/` | register header |
| `scripts/` | generators of the two constant tables in `rtl/` |
| `tools/` | everything that names the synthesis, layout, simulation and equivalence tools |
