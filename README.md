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

The repository also holds Neath-CPR's two companion blocks, each usable
alone: a 2x2 MIMO butterfly equalizer with CMA, radius-directed and
decision-directed LMS that feeds Neath-CPR's input, and an overlap-save
chromatic-dispersion compensator that feeds the equalizer's input. They are
described under [2x2 MIMO equalizer](#2x2-mimo-equalizer) and
[Chromatic-dispersion compensator](#chromatic-dispersion-compensator) below.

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

This is release 1.0 of Neath-CPR. The block has every feature of its
requirements. It passes lint, elaboration, the tests, coverage, the formal
proofs and the mutants in CI, and full-size synthesis of its units
(`make synth`), layout (`make pnr`),
equivalence of the routed netlists (`make equiv`) and the gate-level runs
(`make gls`) outside it, with the results below. The known issues at the end
are aims and limits of the checks that remain open. None of them loses,
duplicates or corrupts data or hangs the block.

## Building and testing

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 128-lane and 8-lane builds of every block |
| `make elab` | elaboration with chip rules: no latch, loop, undriven or multiply driven net |
| `make test` | unit, top-level and model tests of every block, fixed seeds, assertions on |
| `make sweep` | SNR penalty of the fixed-point model against the floating-point BPS |
| `make eq-sweep`, `make eq-targets`, `make eq-settings` | the equalizer's word-length sweep, its convergence and tracking targets, and the sweep that chose its settings of each format, on its models |
| `make cd-sweep`, `make cd-targets` | the compensator's word-length sweep and its SNR targets, on its models |
| `make coverage`, `make formal`, `make mutants` | sign-off checks of every block, see `doc/signoff.rst` |
| `make synth` | full-size synthesis of all three blocks at the slow ASAP7 corner, unit by unit |
| `make pnr` | layout of every block at 8 lanes from one configuration and SDC, Neath-CPR and the equalizer unit by unit and the compensator whole, one report row per layout, then `make equiv` |
| `make equiv` | equivalence of each unit's routed netlist with its RTL (`make equiv-UNIT` for one) |
| `make gls` | the synthesized 8-lane tops of both blocks in gate-level testbenches, from X and against the models (`make gls-nc`, `make gls-eq`) |

CI runs `bash .ci/run`, which installs the Python packages and runs `make lint
elab test coverage formal mutants`. Each cocotb test runs on a model built
without assertions, and every run is then replayed cycle by cycle in a plain
testbench with every assertion on, which fails on an assertion or on any
output that differs from the recorded one (`tools/README.rst`). Lint runs
beside the other targets from the start, and the formal proofs beside
coverage. Coverage replays the runs that `make test` recorded instead of
running cocotb again. On a clean clone with an empty HOME, `.ci/run` passed in
1,045 s on eight cores (elab 12 s, test 515 with 449 tests passed, coverage
263, mutants 253, and beside them lint 243 and formal 252), including the
installation of the Python packages, and left an 8.5 GB build folder. Held to
two cores by `taskset`, the run before the bank-switch tests were added passed
in 1,927 s, and the present tree has not been run that way (elab 14 s, test 853, coverage 645, mutants 410,
and beside them lint 389 and formal 532). `make
synth`, `make pnr`, `make equiv` and `make gls` run outside CI. From a clean
clone on eight cores, a plain `make synth` passed in 22 minutes and a plain
`make pnr` in 93 minutes, with all 17 layouts meeting their checks and every
proof passing, in about 20 GB of build folders. The tools
behind these targets, their versions and the simulator modes are described in
`tools/README.rst`, and the sign-off checks in `doc/signoff.rst`.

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
because the whole top does not fit the machine (`make synth`). One call
synthesizes the units of all three blocks, and the tables of the three blocks
come from one such run (22 minutes on 8 threads, a plain `make synth`). The metric is built at
the synthesis tool's next effort level, where the default left it 2 ps short
(`tools/README.rst`). Slack is the
synthesis tool's layout estimate. The metric's cell module is built once at
128 lanes, and the paths across the borders of its lane and cell modules are
timed in a second build at 16 lanes. Every net that enters a lane comes from a
settings copy of its own group of 16 lanes, and every net that enters a cell
comes from its own lane, so the 16-lane build times the same border paths as
the 128-lane block.

| unit | instances | cells | registers | macros | slack (ps) |
|---|---|---|---|---|---|
| nc_csr | 1 | 12,157 | 3,597 | 0 | +20 |
| nc_polar | 2 | 174,558 | 31,053 | 0 | +23 |
| nc_fot | 2 | 20,513 | 6,391 | 0 | +2 |
| nc_metric | 2 | 10,911,036 | 1,054,788 | 0 | +2 |
| nc_metric, 16 lanes (border paths) | - | 1,388,250 | 136,038 | 0 | +5 |
| nc_window | 2 | 2,562,374 | 570,576 | 0 | +3 |
| nc_unwrap | 2 | 16,881 | 4,566 | 0 | +254 |
| nc_out | 2 | 414,877 | 51,154 | 36 | +70 |
| block (without the top's port registers) | | 28,212,635 | 3,440,653 | 72 | |

One metric cell is 2,200 cells and one lane about 14,300, so the 4,096 cells
of a polarization make up 82% of its metric.

Sign-off checks, described in `doc/signoff.rst`, run at 8 lanes: line and
branch coverage of 100% and 100% over all RTL files, with two written
exclusions, and all 80 cover points of the test plan hit (`make coverage`),
five k-induction proofs with their
cover checks (`make formal`), and 30 mutants of which 25 are killed, 4 proved
equivalent and 1 waived (`make mutants`).

### Layout, equivalence and gate level

The 8-lane top is 2,087,791 cells after synthesis (`make gls`), far beyond
what the layout flow can place on the project's machines, so `make pnr` lays
the block out unit by unit at 8 lanes on ASAP7 from `syn/config.mk` and
`syn/nc_top.sdc`. The metric is laid out as its settings unit
(`nc_metric_settings`), its lane and its cell, which make up all of it. Every
unit routes with no DRC violation, the design rule check of every final layout
finds nothing, and every unit meets setup and hold at both corners at 480 MHz
(`make pnr`). Slack is in ps, and cells include the clock tree, buffers and
taps.

| unit | cells | area (um2) | utilization | WC setup | WC hold | BC setup | BC hold | DRC | final check | unrouted |
|---|---|---|---|---|---|---|---|---|---|---|
| nc_csr | 16,178 | 1,967.7 | 53.2% | +237.79 | +41.28 | +320.35 | +22.64 | 0 | 0 | 0 |
| nc_polar | 12,916 | 1,625.9 | 48.5% | +185.08 | +45.43 | +617.35 | +16.20 | 0 | 0 | 0 |
| nc_fot | 6,050 | 764.5 | 56.3% | +122.11 | +25.29 | +580.44 | +16.88 | 0 | 0 | 0 |
| nc_metric_settings | 47,744 | 5,663.3 | 63.7% | +326.71 | +32.66 | +804.81 | +12.24 | 0 | 0 | 0 |
| nc_metric_lane | 18,586 | 2,061.2 | 52.9% | +165.64 | +39.00 | +604.30 | +15.67 | 0 | 0 | 0 |
| nc_metric_cell | 2,769 | 276.2 | 52.2% | +53.03 | +39.44 | +548.56 | +14.60 | 0 | 0 | 0 |
| nc_window | 420,698 | 53,407.2 | 66.9% | +86.12 | +41.22 | +603.13 | +6.95 | 0 | 0 | 0 |
| nc_unwrap | 1,697 | 201.8 | 20.0% | +656.85 | +19.81 | +841.14 | +17.57 | 0 | 0 | 0 |
| nc_out (3 macros) | 40,586 | 5,095.2 | 54.1% | +224.86 | +66.82 | +643.89 | +33.70 | 0 | 0 | 0 |

Every border between two units is timed from both sides by the same two
figures (`doc/signoff.rst`). The block's clock is taken to reach every unit's
clock pin at once, a border signal may change from 70 ps after the edge on,
and it has settled half a period after the edge. The unit that drives a
border is held to these times at its outputs and the unit behind it assumes
them at its inputs, with 20 ps of hold and 80 ps of setup to spare for the
wires and the skew between the units. The table gives that border figure, the
tree's earliest and latest register at each corner, and the hold buffers on
paths from the inputs and to the outputs (`make pnr`).

| unit | border figure (ps) | tree at WC (ps) | tree at BC (ps) | hold buffers | at inputs | at outputs |
|---|---|---|---|---|---|---|
| nc_csr | 70 | 133 to 155 | 71 to 83 | 460 | 421 | 0 |
| nc_polar | 70 | 131 to 157 | 69 to 82 | 355 | 327 | 0 |
| nc_fot | 70 | 107 to 126 | 57 to 67 | 933 | 860 | 0 |
| nc_metric_settings | 70 | 180 to 217 | 100 to 118 | 16,029 | 15,783 | 0 |
| nc_metric_lane | 70 | 125 to 149 | 69 to 79 | 775 | 769 | 0 |
| nc_metric_cell | 70 | 62 to 74 | 34 to 39 | 23 | 23 | 0 |
| nc_window | 70 | 337 to 397 | 196 to 238 | 75,286 | 67,376 | 0 |
| nc_unwrap | 70 | 83 to 98 | 44 to 51 | 121 | 121 | 0 |
| nc_out | 70 | 96 to 296 | 60 to 156 | 6,794 | 3,213 | 0 |

`make equiv` proved the routed netlist of every unit equal to its RTL at
8 lanes, with the macros of `nc_out` compared at their pins and no x of the
RTL taken as a free value.

| unit | cells | result | seconds |
|---|---|---|---|
| nc_csr | 15,501 | equal | 6 |
| nc_polar | 12,272 | equal | 7 |
| nc_fot | 5,709 | equal | 4 |
| nc_metric_settings | 46,520 | equal | 8 |
| nc_metric_lane | 17,891 | equal | 10 |
| nc_metric_cell | 2,599 | equal | 3 |
| nc_window | 412,842 | equal | 87 |
| nc_unwrap | 1,404 | equal | 2 |
| nc_out | 39,382 | equal | 45 |

`make gls` ran the synthesized 8-lane top from X in the four-state simulator
with the kit's cell models (27 s and 3.4 GB for the simulation). Every control output
was known in each of the 660 cycles after reset, all 105 registers read back
to back from the first cycle after reset returned their reset values, and a
16-QAM stream with gaps and one commit to pMAP came out bit-exact to the
model (380 beats, epochs 0 and 1 on both polarizations).

## 2x2 MIMO equalizer

The equalizer is the first companion block of Neath-CPR and sits ahead of it
in the receiver. It takes both polarizations at two samples per symbol, undoes
the polarization rotation and the residual intersymbol interference with a
butterfly of four 15-tap T/2-spaced complex filters, and hands 128 symbols per
clock per polarization to Neath-CPR in the form that Neath-CPR takes. The taps
adapt blindly with the constant modulus algorithm (CMA) or the radius-directed
equalizer (RDE), or with decision-directed LMS (DD) once the signal is open,
where a small blind phase search over the adaptation lanes, derotated by a
blind frequency estimate, gives the carrier phase of the decisions. The block
has its own top (`nc_eq_top`, file list `rtl/nc_eq_top.f`), its own APB4 port
and its own tests, and runs without Neath-CPR.

The equalizer is complete and bit-exact to its model, and it is not yet
released. It passes lint, elaboration, the tests, coverage, the formal proofs
and the mutants in CI, and its gate-level runs (`make gls`) and the chain into
Neath-CPR pass. Every unit meets the clock in its full-size synthesis
(`make synth`). Every unit of its layout meets setup and hold at both
corners, and every routed unit is proved equal to its RTL (`make pnr`).
`.ci/run` passes within the hour on two cores.

```
 i_x_smp, i_y_smp, i_valid (256 samples per polarization and clock)
   |
   +--> nc_eq_fir: history, 4 filters x 15 taps, 128 lanes x 2 ----------------> o_x_sym, o_y_sym, o_valid
   |        ^                     | adaptation lanes 56..71, search lanes 49..78
   |        |                     v
   |        |               nc_eq_err: frequency estimate F (nc_eq_freq), carrier
   |        |               search (nc_eq_search), CMA / RDE / DD error, error power
   |        |                     |
   +--> delay line (RAM) ---------+--> nc_eq_grad: 60 complex gradients, loss of signal
   |                                    |
   |        +------- tap copies ------- nc_eq_taps: accumulators, update, leak, commands
   |
 APB4 <--> nc_eq_csr: staging, two banks, commits, staged taps and snapshot, status, counters
```

### Features

- 128 output lanes per polarization at 480 MHz from 256 input samples per
  polarization and clock, one input valid for both polarizations, one clock
  and one synchronous active-low reset.
- Four 15-tap T/2-spaced complex filters of 10-bit taps from 24-bit
  accumulators, with the sample history carried across valid gaps, so the
  output never depends on where the gaps fall.
- CMA, RDE and DD-LMS on 16 adaptation lanes per polarization, QPSK, 16-, 64-
  and 256-QAM, a programmable grid step and CMA radius, power-of-two step
  sizes and error scales per mode, leak and freeze.
- DD decisions from a 32-phase Euclidean blind phase search over a window of
  up to 15 lanes, on lanes derotated by a blind frequency estimate that can be
  read, held and written.
- Adaptation suspended on loss of signal, with a status bit per polarization,
  so that the taps survive any length of zero input.
- Tap load, capture, centre and orthogonal restart on all 60 taps in one cycle,
  with every update of a beat that read the old taps discarded.
- Live reconfiguration through two register banks and a bank tag carried by
  every beat from its entry to its tap update.
- Fixed latency of 8 cycles in every mode, no stall, no output backpressure,
  and an adaptation delay of 42 cycles from a beat's entry to the first beat
  that sees its update.

The output has no backpressure and the input no ready signal: a beat leaves
8 cycles after it enters, and the receiver must take it. Ports and registers
are in `doc/equalizer_interface.rst`, the bit-exact arithmetic and timing of
every unit in `doc/equalizer_specification.rst`, the review of its plan and
specification in `doc/design_review.rst`, and the C register header is
`sw/nc_eq_regs.h`. The reset settings are those of 16-QAM at a grid step of
48 output counts, the scale of Neath-CPR's own reset bank. The settings that
software writes for each format are a table of the specification, chosen by
`make eq-settings`.

### Measured results

Each figure names the make target that measured it. SNR figures are Es/N0
with 2x10^5 symbols per point, BER counted after the floating-point BPS of
Neath-CPR's model and differential decoding.

| quantity | target | measured | make target |
|---|---|---|---|
| latency, every mode, with and without gaps | at most 16 cycles, fixed | 8 cycles, one output per input beat, in every test | `make test` |
| RTL against the bit-exact model | every output and captured tap | bit-exact in all 116 top-level and 7 error-unit tests, 128 and 8 lanes | `make test` |
| fixed-point penalty at a BER of 1e-2, 16-QAM, DD after CMA, DGD 0.5 symbol, dvTs 1e-4, random rotation | within 0.3 dB | +0.02 dB (17.14 against 17.12 dB) | `make eq-sweep` |
| convergence from the centre spike, CMA then DD, 20 random rotations, default settings | converges and holds DD | 20 of 20, median 425 beats, worst 900 | `make eq-targets` |
| DD under a rotation of 100 krad/s, 16-QAM | held | held, +0.22 dB; fastest rate held 200 krad/s | `make eq-targets` |
| re-convergence after 1 ms of zero input with valid high, leak shift 12 | re-converges in CMA | taps kept, open at once (0 beats) | `make eq-targets` |
| 200 MHz offset, DD held in every format at the SNR of a BER of 1e-2 and 3 dB above, each format's settings | held | held in QPSK, 16-, 64- and 256-QAM | `make eq-targets` |
| equalizer into Neath-CPR at 128 lanes, DP-16QAM, Es/N0 26 dB, DGD 0.5 symbol, dvTs 1e-4, 200 MHz, CMA from the centre spike then DD, Neath-CPR at its reset settings | both blocks bit-exact, decisions error-free after convergence | 1,000 beats of the equalizer and 999 per polarization of Neath-CPR bit-exact; equalizer open at beat 400, DD from beat 504, Neath-CPR's frequency within 10% at beats 845 and 861; 0 errors in 17,664 decoded symbols per polarization | `make test` |

With a 200 MHz offset, the share of wrong DD decisions is printed against a
slicer given the true phase, with the rms phase error of the carrier search
against the true phase (`make eq-targets`). Each format runs with its row of
the specification's settings table. The last row keeps the reset (16-QAM)
step sizes for 256-QAM and is printed only.

| format | settings | Es/N0 (dB) | wrong DD decisions | with the true phase | phase error (degrees) |
|---|---|---|---|---|---|
| QPSK | table | 7.3 / 10.3 | 2.9 / 0.3% | 2.1 / 0.2% | 7.5 / 4.3 |
| 16-QAM | table | 13.9 / 16.9 | 10.0 / 1.1% | 5.8 / 0.7% | 7.9 / 3.0 |
| 64-QAM | table | 19.7 / 22.7 | 27.3 / 7.0% | 16.3 / 3.4% | 9.5 / 4.1 |
| 256-QAM | table | 25.4 / 28.4 | 46.8 / 23.7% | 29.0 / 9.9% | 13.9 / 10.1 |
| 256-QAM | 16-QAM step sizes | 25.4 / 28.4 | 62.1 / 54.5% | 48.6 / 38.4% | 14.1 / 13.9 |

The word-length sweep (`make eq-sweep`) shortens one word at a time and then
all together, with the shifts moved so that the loop gain stays the same. Only
the tap width matters: 9-bit taps cost +0.08 dB and 8-bit taps +0.31 dB, a
22-bit accumulator, 10-bit error, 2 fractional bits of the DD term and a
10-bit metric each cost +0.02 dB, and all of these together +0.08 dB. The
block keeps the widths of the specification.

Full-size synthesis at the slow ASAP7 corner and 480 MHz runs unit by unit
(`make synth`), in the same call as Neath-CPR's units, with the filter's lane
kept as a module and built once, as Neath-CPR's metric lane is, and its border
paths timed in a 16-lane build. Every unit meets the clock, the gradient unit
at the synthesis tool's next effort level, where the default left it 19 ps
short.

| unit | cells | registers | macros | slack (ps) |
|---|---|---|---|---|
| nc_eq_fir | 6,298,020 | 506,212 | 0 | +26 |
| nc_eq_fir, 16 lanes (border paths) | 787,683 | 63,700 | 0 | +53 |
| nc_eq_err | 3,221,129 | 433,796 | 9 | +47 |
| nc_eq_grad | 1,052,577 | 100,867 | 26 | +25 |
| nc_eq_taps | 140,169 | 15,848 | 0 | +12 |
| nc_eq_csr | 16,679 | 3,556 | 0 | +13 |
| block | 10,728,574 | 1,060,279 | 35 | |

The equalizer's sign-off checks run at 8 lanes beside Neath-CPR's
(`doc/signoff.rst`). Its tests reach 100% of the lines and branches of every
`rtl/nc_eq_*.sv` file, with two written exclusions, and hit all 62 cover
points of its test plan (`make coverage`). Of its 30 mutants 29 are killed and
1 is proved equivalent by eqy (`make mutants`). The mutant that reads the
loss-of-signal threshold a stage late is killed by `test_eq_banks`, because
`test_eq_modes`, which killed it before, no longer reaches such a switch once
its settings are written as it asks. The commit rules of the
register unit and the commands and discard window of the tap unit are proved
by k-induction (`make formal`).

### Layout, equivalence and gate level

`make pnr` lays the equalizer out beside Neath-CPR, unit by unit at 8 lanes
from the same `syn/config.mk` and `syn/nc_top.sdc`, with its units read from
`rtl/nc_eq_top.f`. The filter is laid out whole. The error unit is laid out in
two levels (`doc/signoff.rst`). Its carrier search `nc_eq_search`, one
instance per polarization and most of the unit, is laid out first as a unit
of its own, and the rest of `nc_eq_err` places both routed searches as macros
from their abstract and timing models. The frequency estimate `nc_eq_freq` is
also laid out alone. Every unit routes with no DRC violation and the final
design rule check finds nothing. Every unit meets setup and hold at both
corners at 480 MHz (`make pnr`). The register unit is clocked through eight
buffers ahead of its tree, so that its bank outputs hold at the border figure
without hold buffers of their own, and the error unit's tree is not balanced
to the searches' own insertion, so that the hold delay of its bank inputs goes
to the searches' inputs (`doc/signoff.rst`). Slack is in ps, and the area of
`nc_eq_err` includes its macros.

| unit | cells | area (um2) | utilization | WC setup | WC hold | BC setup | BC hold | DRC | final check | unrouted |
|---|---|---|---|---|---|---|---|---|---|---|
| nc_eq_csr | 27,493 | 2,786.1 | 30.4% | +31.05 | +39.94 | +241.75 | +16.82 | 0 | 0 | 0 |
| nc_eq_taps | 190,948 | 19,384.5 | 56.6% | +83.78 | +58.56 | +590.21 | +17.06 | 0 | 0 | 0 |
| nc_eq_grad (17 macros) | 633,246 | 82,119.7 | 51.0% | +34.26 | +49.31 | +282.57 | +9.92 | 0 | 0 | 0 |
| nc_eq_fir | 478,999 | 59,414.4 | 50.4% | +148.22 | +50.37 | +513.62 | +16.25 | 0 | 0 | 0 |
| nc_eq_search | 482,732 | 57,593.5 | 38.1% | +160.75 | +61.04 | +326.29 | +5.95 | 0 | 0 | 0 |
| nc_eq_freq | 35,414 | 4,613.4 | 47.7% | +307.50 | +38.70 | +983.42 | +4.80 | 0 | 0 | 0 |
| nc_eq_err (2 searches, 5 macros) | 167,550 | 330,874.0 | 88.0% | +153.83 | +42.50 | +697.63 | +5.49 | 0 | 0 | 0 |

The borders are covered as in Neath-CPR, with a border figure of 250 ps, and
the search, whose ports face only the error unit, keeps a figure of its own
(`doc/signoff.rst`). The equalizer's banks settle after three tenths of the
period, and the frequency estimate, error power and errors that the error unit
hands on may take four fifths of it.

| unit | border figure (ps) | tree at WC (ps) | tree at BC (ps) | hold buffers | at inputs | at outputs |
|---|---|---|---|---|---|---|
| nc_eq_csr | 250 | 396 to 482 | 214 to 241 | 2,529 | 2,193 | 30 |
| nc_eq_taps | 250 | 278 to 330 | 166 to 194 | 27,033 | 12,851 | 12,997 |
| nc_eq_grad | 250 | 286 to 656 | 168 to 391 | 21,553 | 17,935 | 0 |
| nc_eq_fir | 250 | 416 to 482 | 238 to 284 | 17,143 | 17,129 | 0 |
| nc_eq_search | 410 | 638 to 721 | 362 to 409 | 18,942 | 3,620 | 0 |
| nc_eq_freq | 250 | 212 to 256 | 117 to 137 | 599 | 510 | 85 |
| nc_eq_err | 250 | 139 to 460 | 90 to 259 | 3,776 | 3,341 | 0 |

`make equiv` proved each of these routed netlists equal to its RTL at 8 lanes
with no x of the RTL taken as a free value, with the searches and register
files of `nc_eq_err` compared at their pins. The proofs of `make pnr` run
with no memory budget. The search's proof has needed up to 19 GB, and runs
limited to 8 and 9 GB (`EQUIV_MEM_GB`) ran out of memory.

| unit | cells | result | seconds |
|---|---|---|---|
| nc_eq_csr | 26,251 | equal | 9 |
| nc_eq_taps | 187,174 | equal | 65 |
| nc_eq_grad | 618,986 | equal | 323 |
| nc_eq_fir | 468,174 | equal | 246 |
| nc_eq_search | 469,037 | equal | 303 |
| nc_eq_freq | 34,137 | equal | 31 |
| nc_eq_err | 158,841 | equal | 111 |

`make gls` synthesized the equalizer's 8-lane top (2,012,272 cells, 249,453
registers, 22 macros, the filter's lane kept as a module) and ran it from X
in its own testbench with the kit's cell models (32 s, 3.9 GB). Every control
output (`o_valid`, `o_pready`, `o_pslverr`) was known in each of the 1,119
cycles after reset, all 264 registers read back to back from the first cycle
after reset returned their reset values, a 16-QAM stream with gaps switched
from CMA to DD by one commit under traffic came out bit-exact to the twin
(320 beats), and a capture under traffic read back all 120 tap components
equal to the twin's.

## Chromatic-dispersion compensator

The CD compensator is the second companion block of Neath-CPR and sits at the
front of the receiver, ahead of the equalizer. It removes the bulk chromatic
dispersion of the fibre from both polarizations at two samples per symbol with
an overlap-save filter in the frequency domain: every valid beat forms a
512-sample frame of the previous beat and itself, which is transformed,
multiplied bin by bin by a set of 512 complex coefficients, transformed back,
and its second half is the output beat. Software computes the coefficients for
the link and writes them over the block's own APB4 port, and a commit switches
to a new set between two beats. The output has the form of the equalizer's
input, so the two blocks connect port to port. The block has its own top
(`nc_cd_top`, file list `rtl/nc_cd_top.f`) and its own tests, and runs without
the other blocks.

The compensator is complete and bit-exact to its model, and it is not yet
released. It passes lint, elaboration, the tests, coverage, the formal proofs
and the mutants in CI, and its units meet 480 MHz in full-size synthesis
(`make synth`). Its 8-lane top is laid out whole, meets 480 MHz at both
corners and is proved equal to its RTL (`make pnr`, `make equiv`). Its
gate-level runs, test plan and a chain into the equalizer follow.

```
 i_x_smp, i_y_smp, i_valid (256 samples per polarization and clock)
   |
   +--> nc_cd_frame: input register, history of each polarization, bank tag and epoch
   |        | x frame (512)              | y frame (512)
   |        v                            v
   |     nc_cd_fft, forward          nc_cd_fft, forward       19 cycles each
   |        |                            |
   |     nc_cd_coef, 512 multiplies  nc_cd_coef              <-- both banks
   |        |                            |
   |     nc_cd_fft, inverse          nc_cd_fft, inverse
   |        v                            v
   +--> nc_cd_out: second half, round, saturate, epoch -----------> o_x_smp, o_y_smp, o_valid, o_epoch
 APB4 <--> nc_cd_csr: staging coefficients, two banks, commits, epoch, status, counters
```

### Features

- 256 samples per polarization and clock at 480 MHz (61.44 GBd at two samples
  per symbol), one input valid for both polarizations, one clock and one
  synchronous active-low reset.
- Fully parallel, pipelined 512-point transforms, one frame per polarization
  per clock: nine radix-2 columns grouped as radix 8, quarter turns as exact
  sign and swap, constant twiddle multiplies in five columns (1,208 per
  transform), 14-bit words, 12-bit twiddles, per-column scaling, rounding and
  saturation that never wraps.
- 512 general complex multiplies per polarization by 10-bit coefficients with
  unity 256, applied exactly as written, so that a set can also carry a gain,
  a timing shift or a measured response. Impulse responses of up to 257
  samples, which covers 2,400 ps/nm with margin.
- The history of each polarization kept across any gap, so the output never
  depends on where the gaps fall.
- Live coefficient changes through a staging copy and two banks. A commit
  applies from the next valid beat, every frame is multiplied by the bank of
  its entry, and a commit is refused while the old bank is still in use. Every
  output beat carries the epoch of the set that filtered it.
- Saturation events of the forward transform, the multiply, the inverse
  transform and the output, counted per polarization with sticky flags.
- Fixed latency of 43 cycles, no stall, no output backpressure. The reset set
  is a pure delay of 128 samples.

The output has no backpressure and the input no ready signal: a beat leaves 43
cycles after it enters, and the receiver must take it. Ports and registers are
in `doc/cd_interface.rst`, the bit-exact arithmetic and timing in
`doc/cd_specification.rst`, the review of its plan and specification in
`doc/design_review.rst`, and the C register header is `sw/nc_cd_regs.h`. The
coefficient function that software uses for a given dispersion is in the
specification and in `dv/model/cdmodel/coef.py`. The forward transform has a
coherent gain, so a constant input or a pure tone of 32 counts or more
saturates it. The block is made for noise-like signals such as dispersed QAM,
with any DC removed upstream.

### Measured results

Each figure names the make target that measured it. SNR figures are Es/N0 at
a BER of 1e-2 with 2x10^5 symbols per point and polarization, at an input rms
of 64 counts, counted by a matched filter at the known sampling phase and a
slicer with the known carrier phase after the compensator.

| quantity | target | measured | make target |
|---|---|---|---|
| latency, with and without gaps | at most 48 cycles, fixed | 43 cycles (23 at 8 lanes), one output beat per input beat, in every test | `make test` |
| full rate at 100% valid | no stall | one beat a cycle in and out | `make test` |
| one stream under two gap patterns | the same output | the same output | `make test` |
| RTL against the bit-exact model | every output sample, epoch and counter | bit-exact in all 81 top-level and transform tests, 128 and 8 lanes | `make test` |
| fixed-point penalty, 16-QAM, +2,400 / -2,400 ps/nm | within 0.3 dB | +0.00 / +0.00 dB | `make cd-targets` |
| fixed-point penalty, 64-QAM, +2,400 / -2,400 ps/nm | printed only | +0.01 / +0.01 dB | `make cd-targets` |
| floating-point compensator against no dispersion, 16-QAM, +2,400 / -2,400 ps/nm | within 0.2 dB | -0.02 / +0.01 dB (13.89 and 13.91 against 13.91 dB) | `make cd-targets` |
| largest dispersion within 1 dB, 16-QAM | printed only | about 3,830 ps/nm (+0.18 dB at 3,600, +0.74 dB at 3,800, +1.54 dB at 3,900) | `make cd-targets` |
| random commits under 16-QAM traffic with gaps | 20 or more, bit-exact, right epoch, nothing lost or duplicated | 26 commits at 8 lanes (8 in gaps, 10 refused inside the hold) and 6 at 128 lanes, every beat bit-exact with its epoch, impulse markers in place | `make test` |
| use case 1, 16-QAM through 2,400 ps/nm with ASE and gaps, coefficients committed under traffic | bit-exact, error-free at high SNR | bit-exact, 0 errors after the commit (BER 0.49 without compensation) | `make test` |

The word-length sweep (`make cd-sweep`, 16-QAM at +2,400 ps/nm) shortens one
word at a time and then all together. A 10-bit transform word costs +0.10 dB,
a 5-bit twiddle +0.30 dB and a 5-bit coefficient +0.25 dB, and 12-bit words
with 8-bit twiddles and coefficients together cost +0.02 dB. The block keeps
the plan's widths (14-bit words, 12-bit twiddles, 10-bit coefficients), which
cost +0.00 dB, for headroom.

Full-size synthesis at the slow ASAP7 corner and 480 MHz runs unit by unit
(`make synth`), with the transform's column stages kept as modules and their
border paths timed in a 16-lane build, as the metric's and the filter's are.
The forward transform is the unit, and the inverse differs only in the signs
of its twiddle products. Every unit meets the clock. The frames and bins that
the units hand on settle after three tenths of the period on both sides of
their borders (`syn/nc_top.sdc`).

| unit | instances | cells | registers | macros | slack (ps) |
|---|---|---|---|---|---|
| nc_cd_frame | 1 | 65,735 | 18,442 | 0 | +63 |
| nc_cd_fft, forward | 4 | 1,300,542 | 274,838 | 0 | +5 |
| nc_cd_fft, 16 lanes (border paths) | - | 100,561 | 21,688 | 0 | +20 |
| nc_cd_coef | 2 | 702,961 | 88,668 | 0 | +16 |
| nc_cd_out | 2 | 26,717 | 4,625 | 0 | +352 |
| nc_cd_csr | 1 | 96,302 | 31,140 | 0 | +6 |
| block, the forward transform counted for all four (without the top's tag and flag delay lines) | | 6,823,561 | 1,335,520 | 0 | |

The compensator's sign-off checks run at 8 lanes beside the other blocks'
(`doc/signoff.rst`). Its tests reach 100% of the lines and branches of every
`rtl/nc_cd_*.sv` file with no written exclusion (`make coverage`), and it has
no test plan with cover points yet. All 30 of its mutants are killed (`make
mutants`), one of them by a test of the saturation counters that was added
after it survived the first run. The commit rules of the register unit and the
accounting of the frame unit are proved by k-induction (`make formal`).

### Layout and equivalence

The 8-lane top is 220,621 cells after synthesis, so `make pnr` lays the
compensator out whole as `nc_cd_top`, from the same `syn/config.mk` and
`syn/nc_top.sdc` as the other blocks and with its sources read from
`rtl/nc_cd_top.f`. Every unit is in that one layout: the frame unit, both
transforms and the multiply of each polarization, the output and register
units and the top's own tag, flag and epoch delay lines. The frames, bins
and banks between the units are therefore timed as paths inside it. The
block's ports keep the shared border figure of 70 ps and half the period, and
the APB port and the reset a fifth of the period (`doc/signoff.rst`). The
layout took 8 minutes on three cores and at most 3.3 GB. It routes with no DRC
violation, the final design rule check finds nothing, and it meets setup and
hold at both corners at 480 MHz (`make pnr`). Slack is in ps.

| unit | cells | area (um2) | utilization | WC setup | WC hold | BC setup | BC hold | DRC | final check | unrouted |
|---|---|---|---|---|---|---|---|---|---|---|
| nc_cd_top | 251,071 | 33,797.3 | 48.5% | +233.93 | +30.62 | +660.75 | +6.35 | 0 | 0 | 0 |

| unit | border figure (ps) | tree at WC (ps) | tree at BC (ps) | hold buffers | at inputs | at outputs |
|---|---|---|---|---|---|---|
| nc_cd_top | 70 | 307 to 368 | 175 to 213 | 10,571 | 9,296 | 20 |

`make equiv` proved the routed netlist equal to the RTL at 8 lanes with no x
of the RTL taken as a free value.

| unit | cells | result | seconds |
|---|---|---|---|
| nc_cd_top | 244,222 | equal | 173 |

## Known issues

| issue | reason |
|---|---|
| No whole polarization has been synthesized, and the metric's border paths are timed at 16 lanes only | The flat 128-lane metric does not fit in memory. The 16-lane build has the same fanout on every net that crosses a lane or cell border as the 128-lane block. |
| The metric is 10.91 million cells per polarization (`make synth`), above the aim of half its former 19.3 million (9.7 million) | Two sizings were synthesized: the root form at the first word lengths (8-bit table root, 2 fractional bits of `a`) gave 13.0 million, and the swept word lengths gave 10.85 million with one fractional bit of `a` and 10.96 million with the integer `a` that is built. A coarser angle distance on top of them measured +0.24 dB for 256-QAM in pMAP, above its former +0.23 dB, and a 10-bit metric, which would change the reset bank, was only screened at 5x10^4 symbols. The cells are 82% of the metric. |
| The block is 28.2 million cells, above the planned 5 to 15 million | The metric array is 21.8 million of it. |
| 256-QAM misses 0.3 dB against the floating-point BPS in the Euclidean metric (+0.35 dB, pMAP +0.23 dB) | Five candidate rings are kept for area. Seven would give -0.01 dB (Euclidean) and +0.10 dB (pMAP). The requirement's 0.3 dB applies to 16- and 64-QAM, which hold it. |
| Coverage is measured at 8 lanes only | A 128-lane Verilator build of the top does not finish on a 24 GB machine. The lines and branches are the same at both sizes. |
| The random-commit test counts slips far from a switch instead of failing on them | At 20 dB, epochs drawn with N = 3 and pMAP slip on their own (6 in 52 commits, also in the model with no commit). Slips within 159 symbols of a switch fail the test. |
| OpenROAD's own design rule check, run as DEF on the final layouts of an earlier round of `make pnr`, reported 503 items in seven units where the flow's check of the same layouts reported none, and it has not been run on the present layouts | Corner spacing items on M2 and M3 (129) come from its reading of the corner rule as the larger axis gap, and the min-width items (3) are routing patches that overlap a wider wire end, so neither is a violation (`doc/signoff.rst`). Corner spacing items on M4 and M6 (6) and end-of-line, keep-out and spacing items on M1 to M4 (365, nearly all between shapes of one net) have not been explained, although the platform's KLayout deck flags none of the places of OpenROAD's items in `nc_fot`. `nc_window` was not checked this way, because the machine ran out of memory when the check had reached 11 GB. |
| The platform's KLayout deck, run on an earlier layout of `nc_fot` alone, flagged 82 items of M4 and M5 tip-to-tip and parallel-run rules (M4.S.3, M4.S.5, M5.S.5) and items within the standard cells | The LEF that the router follows does not carry these rules, and the deck is not part of `make pnr` (29 minutes on one core for `nc_fot`). The items have not been analysed. |
| The open static timer, run on the routed netlist, constraints and parasitics of an earlier layout of `nc_eq_csr`, read its BC hold 6.6 ps worse than the router's own timing of the same files, and units whose BC hold is under 7 ps in the router (`nc_eq_search` +5.95, `nc_eq_err` +5.49, `nc_eq_freq` +4.80, `nc_cd_top` +6.35, `nc_window` +6.95) have not been timed that way (`make pnr`) | The open timer places that unit's BC clock about 4 ps earlier. Sign-off here is the router's timing, and the difference has not been traced. |
| Every border is covered on the assumption that the top brings the clock edge to the clock pin of every unit at the same time, with 20 ps of hold and 80 ps of setup for the wires and the skew between units | No top with the laid-out units placed in it has been built or timed. |
| The units with deep clock trees carry many hold buffers at their inputs, `nc_window` 67,376 (16% of its cells), `nc_metric_settings` 15,783 and the equalizer's filter and gradient units about 17,000 to 18,000 each, and the equalizer's tap unit carries 12,997 at its outputs (`make pnr`) | One border figure serves both corners and every unit. An input into registers that the unit's tree clocks late at WC needs the whole difference as delay, and an output that leaves early at BC likewise. A top whose tree gave each unit its clock earlier by the unit's own insertion would remove most of them, and budgets would then be drawn from each unit's tree. |
| 256-QAM with a 200 MHz offset and the reset (16-QAM) step sizes gives 62.1 and 54.5% wrong DD decisions, against 46.8 and 23.7% with its own settings (`make eq-targets`, printed row) | The reset values suit 16-QAM, and software writes the row of the specification's settings table for another format. With an adaptation delay of 39 cycles this row lost DD at 25.4 dB; with the present 42 it holds on the same seed. |
| The share of wrong DD decisions with a 200 MHz offset is well above that of a slicer given the true phase at 64- and 256-QAM (`make eq-targets`) | At the SNR of a BER of 1e-2, 27.3% against 16.3% at 64-QAM and 46.8% against 29.0% at 256-QAM, with an rms phase error of the carrier search of 9.5 and 13.9 degrees. Its window is at most 15 lanes over 30 search lanes, and the fourth-power frequency estimate was off by up to 75 MHz at 256-QAM. A wider search (a 4-bit `CAR_N` and 46 search lanes) would change the RTL and has not been made. Holding `F` in DD did not help 256-QAM. |
| The carrier search routes only on M2 to M5, and the power grid of `nc_eq_err` warns of 19 missing M4 to M5 vias at the edge of one register file | The search's abstract leaves M6 free for the error unit's power stripes. The missing vias were not checked further, and the router's and the final design rule checks report nothing. |
| The CORDIC keeps two fractional bits, and its angle error grows to about 30 counts below a magnitude of 40 | It matters only for the inner rings of 256-QAM, and the 256-QAM figures above include it. |
| The 16-QAM row of the settings table holds `F` in DD at its value from the last CMA beat, which scatters at `FAVG` 8 (one output held 413 MHz at 13.9 dB with a 200 MHz offset) | DD holds there, with 10.0% wrong decisions against 5.8% with the true phase (`make eq-targets`). |
| In the chain of the equalizer and Neath-CPR, Neath-CPR's frequency tracker runs on the unconverged equalizer output during CMA and pulls in only about 450 beats after the equalizer opens (`make test`) | Neath-CPR stays at its reset settings in that test. Its frequency drifts to about -1.0 to -1.25 times the offset during CMA and overshoots before it settles, where a clean input pulls in within 296 to 339 beats. Holding the tracker until the equalizer opens would avoid it. In one channel of the model at 8 lanes the tracker locked falsely at about -6.6 times the offset for 2,600 beats, and no 8-lane chain run is in the suite. |
| The chain test drives the equalizer at an input level of 40 rather than the nominal 48 | At 48 about 0.4% of input samples clip at 9 bits, which leaves about one decision error per 50 beats per polarization in the model at any SNR. |
| The compensator is not run at gate level, and it has no test plan with cover points and no chain into the equalizer | These follow its first build. |
| The random-commit run has 26 commits at 8 lanes but only 6 at 128 lanes (`make test`) | At 128 lanes every change of a delay set rewrites 512 coefficient registers, about 1,000 cycles of APB each, which the run's traffic does not span. The 128-lane run mixes delay sets, unchanged sets and sets with 8 changed bins. |
| At 8 lanes the model's coefficient function cannot compensate 2,400 ps/nm | The overlap is 16 samples at 8 lanes, and the function's 16-sample taper covers the whole response. The 8-lane tests use 150 ps/nm with a taper of one sample, and the receiver's error-free check at 2,400 ps/nm runs at 128 lanes. |
| A constant or a pure tone of 32 counts or more saturates the forward transform at 512 points (128 at 32 points), so a constant -256 under the reset set comes out as -16 | The transform keeps four halvings in the forward direction, which leave dispersed QAM at an rms of 64 counts about 18 dB below full scale in its bins. The specification states the usable input, and DC must be removed upstream. |
| Under the reset set about 0.02% of output samples differ from the input delayed by 128 samples by one LSB at 128 lanes, so an input of -256 or +255 can on rare beats count an output saturation | The two transforms round at every column. Tests compare every sample with the twin, and check order and count with impulse markers. |
| The full-size transform meets the clock with 5 ps to spare, its 16-lane border build with 20 ps and the coefficient multiply with 16 ps (`make synth`) | The synthesis tool trades spare time for area. Its own estimates for builds for speed left 634 to 895 ps in the worst columns and bins. |
| Coverage leaves out `test_review` and `test_top_offset_largest_gains`, whose settings differ from their 8-lane sections, and the random-start and full-size-only runs (`make coverage`) | The first two were also left out before the replay, when runs were taken once per module. Every figure of the three blocks is reached without them, and they run in `make test`. |
| The wraps of the 32-bit counters of all three blocks, the equalizer's averaging register near its 42-bit limit and its CORDIC input shift above 10 are reached by no test (`make test`) | Software cannot preset the counters, and the other cases need tens of thousands of beats to billions of events. The corner tests (`test_top_extremes`, `test_eq_extremes`, `test_cd_extremes`) check in each case that their stimulus reaches the corner it aims at. |
| The top-level environments of the equalizer and the compensator repeat much of each other's code (cycle loop, APB driver, reset handling), and each block's corner-test module repeats its drive-and-compare loop from test to test | Each block's environment was written for its own twin. A common base in `dv/tests` would hold the shared part. |

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog, one module per file, file lists `nc_top.f`, `nc_eq_top.f` and `nc_cd_top.f` |
| `dv/model/` | Python models: `ncmodel` (channel, floating-point BPS, bit-exact twin, SNR sweep) `eqmodel` (channel, floating-point equalizer, bit-exact twin, sweep, targets) and `cdmodel` (dispersive channel, floating-point overlap-save, bit-exact twin, coefficient function, sweep, targets) |
| `dv/tests/` | cocotb testbenches, unit (`unit/`), top level (`top/`, `eq_top/` and `cd_top/`) and the equalizer chained into Neath-CPR (`chain/`), and the gate-level testbenches (`gate/`) |
| `dv/formal/`, `dv/mutants/`, `dv/coverage/` | sign-off harnesses and tables |
| `doc/` | specifications, interfaces, design review, test plan, sign-off |
| `syn/` | SDC and layout settings |
| `sw/` | register headers `nc_regs.h`, `nc_eq_regs.h` and `nc_cd_regs.h` |
| `scripts/` | generators of the three constant tables in `rtl/` |
| `tools/` | everything that names the synthesis, layout, simulation and equivalence tools |
