Sign-off checks
===============

Three make targets check the verification itself: ``make coverage`` measures
what the tests reach, ``make formal`` proves the ordering and commit
invariants that simulation misses most easily, and ``make mutants`` plants
one-line faults in a copy of the RTL and checks that the tests catch them.
Each target prints its own run time and exits non-zero on any miss, failed
proof or surviving mutant. The make rules are in ``mk/signoff.mk``, which the
``Makefile`` includes.

Coverage
--------

``dv/coverage/run.py`` replays the runs that ``make test`` recorded, so
``make coverage`` runs after ``make test``. Every compiled run that passes
keeps its recording with a key of its model, test, seed and test sources, and
a coverage build replays it on Verilator with line and branch coverage. A
recording that is missing, or whose key no longer matches the RTL, the tests
or the runner, fails coverage (``tools/README.rst``). Runs are taken at 8
lanes, because the lines and branches are the same at every lane count and
the full-size build is far slower. A full-size section whose test module has
no 8-lane section is first run at 8 lanes by the script. Neath-CPR's unit runs
are left out, because they reach no line, branch or cover point that its
top-level runs miss, and they still run in ``make test``. Runs that start from
a random state (``random_init``) run event-driven and are not recorded, so they
are left out. Leaving them out loses one
branch, the magnitude clamp of ``nc_cordic``, which only the unreset pipeline
reaches in the cycles after power-up. No symbol at the ports can take it, so
it is a written exclusion, and ``nc_cordic_formal`` proves the bound. The
coverage files are merged, annotated sources are written to
``build/coverage/annotated`` and the missed lines and branches of each file
to ``build/coverage/missed.txt``.

Every RTL file with a module must reach 90% of its lines and 90% of its
branches. A file with logic but no coverage points fails as not instrumented,
and a failing test fails the target even though its coverage is merged.
Lines of concurrent assertions are excluded automatically, because Verilator
counts their failure action as a line that a passing run never reaches. Every
other exclusion is a row of ``dv/coverage/exclusions.csv`` with its reason,
and the report prints them all.

The test plan (``testplan.rst``) names a cover point for each feature, corner
case and error case. The points are ``cover property`` statements and the
bins of one covergroup in ``dv/coverage/nc_cover.sv``, a module bound into
``nc_top`` in the coverage builds only, so that no RTL file carries them. The
report prints every point with its count. The target fails on a point that
was never hit, on a point of the plan that the coverage data lacks, on a point
in the data that the plan does not name and on a test named in the plan that
does not exist. A point that no test can reach is listed with its reason in
``dv/coverage/cover_waivers.csv``, and a waiver whose point is hit fails as
stale.

The equalizer is measured by a second call, ``run.py --block eq``, which runs
beside the first, on its own file list (``rtl/nc_eq_top.f``) and its own
folders (``dv/tests/eq_top`` and ``dv/tests/unit/eq_err``), at 8 lanes into
``build/coverage/eq``. The same 90% of lines and branches holds for every ``rtl/nc_eq_*.sv`` file with a module,
and its exclusions are rows of ``dv/coverage/eq_exclusions.csv``. Runs that
set a lane count other than 8 in their environment (``test_eq_err_full``) are
left out of it, and run in ``make test`` only. Its cover points are those of
the test plan's equalizer section, in ``dv/coverage/nc_eq_cover.sv`` bound
into ``nc_eq_top``, checked by the same rules, and their waivers are rows of
``dv/coverage/eq_cover_waivers.csv``. Runs of one toplevel are built from the
sources of all of them, so the formal checkers bound in some runs of the
equalizer's top are in all of its replays.

The CD compensator is measured by a third call, ``run.py --block cd``, on
``rtl/nc_cd_top.f`` and its folders (``dv/tests/cd_top`` and
``dv/tests/unit/cd_fft``) at 8 lanes into ``build/coverage/cd``, with the same
90% for every ``rtl/nc_cd_*.sv`` file with a module and its exclusions in
``dv/coverage/cd_exclusions.csv``, which has no row. It has no section of the
test plan yet, so no cover points, and the report says so.

Formal proofs
-------------

The harnesses in ``dv/formal`` run under SymbiYosys with Yosys's ``read_slang``
at 8 lanes. Each holds reset low in the first cycle, leaves every other input
free unless the table says otherwise, and enables the immediate assertions
that the RTL keeps under ```ifdef FORMAL``. The same properties are written as
concurrent assertions in the RTL and run in every simulation. Each harness has
a ``prove`` task (k-induction) and a ``cover`` task that shows the properties
are not vacuous.

.. list-table::
   :header-rows: 1

   * - harness
     - unit
     - properties
     - input assumptions
     - k
   * - ``nc_commit_formal``
     - ``nc_commit``
     - the epoch advances by exactly one at each switch and the active bank
       toggles, a bank is never loaded while a beat of it is in flight or
       entering, no in-flight count underflows, each polarization's tags
       change epoch only on a first beat and by exactly one
     - beats return from the datapath once each and in order, from a queue of
       four beats per polarization that is never overfilled
     - 2
   * - ``nc_csr_formal``
     - ``nc_csr``
     - as above with commits written over APB, and the APB assertions of
       ``nc_apb_regs`` (PSLVERR and commit requests only on an access, no
       counter clear with a commit)
     - as above, and APB4 transfers that hold address, direction, data and
       strobes from setup until ready
     - 2
   * - ``nc_window_formal``
     - ``nc_window``
     - beats leave in order, none lost or duplicated, held beats stay
       contiguous, and any beat chosen by the solver leaves with the tag it
       entered with
     - metrics tied to zero, since they do not steer the tags
     - 10
   * - ``nc_unwrap_formal``
     - ``nc_unwrap``
     - every beat leaves exactly ``LAT_UNWRAP`` cycles after it enters with
       its own tag, and every beat after the first since reset brings exactly
       one beat error
     - none
     - 8
   * - ``nc_cordic_formal``
     - ``nc_cordic``
     - once the pipeline holds symbols from the ports, no magnitude reaches
       the clamp value 1023, and the largest magnitude, 597, is reachable
     - none
     - 10
   * - ``nc_eq_csr_formal``
     - ``nc_eq_csr``
     - the active bank switches in the cycle after an accepted commit and
       only then, a commit inside ``COMMIT_HOLD`` ends with PSLVERR and
       changes neither bank, the active bank is never written and the old one
       not during the hold, an accepted commit loads the staging copy, and
       COMMIT_COUNT and REFUSE_COUNT read the harness's own counts
     - APB4 transfers that hold address, direction, data and strobes from
       setup until ready
     - 2
   * - ``nc_eq_taps_formal``
     - ``nc_eq_taps``
     - a load, centre or orthogonal restart sets every accumulator to its
       value and ``h_prev`` to it, whatever update lands with it, no update
       landing in the ``D_ADAPT`` cycles from the command changes anything,
       a later update moves ``h_prev`` to ``h`` and ``h`` to the clamped sum
       of the unit's own step and leak terms, nothing changes without a
       command or an update, and every component stays within
       ``-(2^23 - 1) .. 2^23 - 1``
     - none, the gradients are free
     - 3
   * - ``nc_cd_csr_formal``
     - ``nc_cd_csr``
     - the tag of entering beats is the harness's own active bank and epoch,
       which change only at an accepted commit, the active bank is never
       loaded, no bank is loaded while a beat that carries it has still to
       reach its select ``CD_HOLD`` cycles after entry, a bank does not
       change while a beat of it is before its select, commits are refused
       exactly inside the hold, a refusal changes nothing, an accepted commit
       loads the staging copy, and COMMIT_COUNT and REFUSE_COUNT read the
       harness's own counts
     - APB4 transfers that hold address, direction, data and strobes from
       setup until ready
     - 2
   * - ``nc_cd_frame_formal``
     - ``nc_cd_frame``
     - one frame a cycle after each valid beat and none otherwise, so none
       lost or duplicated, the frame's second half is its beat and its first
       half the previous valid beat, also across any gap, the history is
       zero after reset, and every frame carries the tag of its entry cycle
     - none
     - 4

The harnesses add invariants of their own where induction needs them, for
example that the in-flight counts equal the beats in the return queue, and
these are proved with the rest. A harness counts as passed only if its
``prove`` task ends in a successful k-induction and its ``cover`` task
reaches every cover statement. No proof is bounded.

The CORDIC harness reads ``nc_cordic`` without its assertions, because the
formal front end does not take its named properties. The concurrent version of
its bound sits in ``nc_polar``, over the magnitudes of all lanes of a valid
beat.

The compensator's harnesses are bound into their units as well, and their
concurrent versions run in every top-level run of ``dv/tests/cd_top``. The
register harness ties the hold counter and the beats in flight to the age of
the last commit, which closes its induction at depth 2.

The equalizer's harnesses are bound into their units. Their concurrent
versions run in the simulator in ``test_eq_taps`` and ``test_eq_registers``,
whose ``runs.ini`` sections add them as sources. The tap harness checks the
value of an update against the unit's own registered step and leak terms,
because proving its own rounding equal took minutes for a single tap; the
simulation assertion checks the full rounding of all 120 components. Yosys
makes tables such as the register decode into ROMs whose contents start free
in the induction step, which gives false failures, so both harnesses map ROMs
to logic first (``memory_map -rom-only``). The tap proof runs on Bitwuzla,
which closes it in under a minute where Yices had not ended after nine.

Mutants
-------

``dv/mutants/mutants.csv`` holds one-line faults, each with its unit, file,
line, old and new text, class (control or data) and the test that should
catch it. They are deliberate test bugs and never a fix. ``draw.py`` draws
the lines with ``shuf`` and the committed ``random_source.bin`` from the
lines of committed RTL files that no earlier draw covered (a line counts as
covered when its text, spacing aside, was in the file at an earlier draw), and gives each draw its
share of 30 mutants in proportion to the mutable lines of its files, half in
control logic (valid, tag, bank, epoch, commit, counters, pointers and state)
and half in datapath arithmetic. Packages and generated tables are not drawn
from. Declarations, port lists, instance connections, loop headers,
elaboration checks and assertions are never mutable lines. Each line's fault
is picked from this fixed list of operators:

.. list-table::
   :header-rows: 1

   * - operator
     - fault
   * - ``invert_condition``
     - ``if (c)`` becomes ``if (!(c))``
   * - ``swap_add_sub``
     - a binary ``+`` becomes ``-`` or the reverse
   * - ``drop_term``
     - one term of a sum or difference is removed
   * - ``off_by_one_constant``
     - a literal grows by one
   * - ``eq_ne``
     - ``==`` and ``!=`` are swapped
   * - ``relational_boundary``
     - ``<`` and ``<=``, or ``>`` and ``>=``, are swapped
   * - ``and_or``
     - ``&&`` and ``||`` are swapped
   * - ``drop_negation``
     - a ``!`` is removed
   * - ``stuck_at_reset``
     - a register takes its reset value on every clock

The table only grows. ``make mutants-draw`` adds the share of RTL lines
committed since the last draw, and a row leaves only if it no longer builds
or its line is gone. A row's line is found by its number, or else by its old
text wherever that occurs exactly once in the file, spacing aside, so a line
that only moved keeps its row. The id of a row that left is never given out again.

``dv/mutants/run.py`` copies the RTL into ``build/mutants/<id>/rtl``, writes
the fault into the copy and runs the row's test module at 8 lanes with the
cocotb runner, taking the module's settings from its folder's ``runs.ini``.
A mutant is killed only by a failed test (a failed check, the testbench's
cycle watchdog or its simulated-time limit) or by a failed assertion that
stops the simulator, and its run stops at the first failed test, whose name
is recorded. A build error, a crash without results or the
wall-clock limit is not a kill. Every named test also runs on the unchanged
RTL, and a failure there fails the target. A survivor is resolved only by a
new test, by an eqy proof that its module, taken as one partition, is equal
to the unchanged one (``equivalent.csv``), or by one of at most two written waivers
(``waivers.csv``).

The equalizer has a table of its own, ``dv/mutants/eq_mutants.csv``, with ids
``e01`` on, drawn by ``draw.py --block eq`` from the ``rtl/nc_eq_*.sv`` files
alone and run by ``run.py --block eq`` after Neath-CPR's table, with
``eq_equivalent.csv`` and ``eq_waivers.csv`` in the same roles. Neath-CPR's
draws take no equalizer file. Sources that a ``runs.ini`` names under
``rtl/`` are taken from the copy, like the file lists, and an eqy proof that
runs past ten minutes counts as not proved.

The CD compensator's table, ``dv/mutants/cd_mutants.csv`` with ids ``c01`` on,
is drawn by ``draw.py --block cd`` from the ``rtl/nc_cd_*.sv`` files and run by
``run.py --block cd`` beside the other two, with ``cd_equivalent.csv`` and
``cd_waivers.csv``. Its rows take ``test_cd_gaps`` for the frame unit,
``test_cd_registers`` for the register unit and ``test_cd_corner``, which
saturates every place, for the others, all at 8 lanes.

Layout, equivalence and gate level
----------------------------------

These checks run outside CI. ``make pnr`` lays the block out at 8 lanes on
the asap7 platform of the stock OpenROAD flow, one unit at a time, from
``syn/config.mk`` and ``syn/nc_top.sdc``. The 8-lane top is about 2.1 million
cells after synthesis, far beyond what the flow can place on the project's
machines, so every unit is laid out on its own: ``nc_csr``, ``nc_polar``,
``nc_fot``, ``nc_window``, ``nc_unwrap``, ``nc_out``, and the metric as its
settings unit (``nc_metric_settings``, the bank copies, weight offsets, group
copies and tag pipeline), its lane (``nc_metric_lane``) and its cell
(``nc_metric_cell``), which make up all of it. The flat 8-lane metric is
about 680,000 cells per polarization and is not laid out whole. Each unit's
die, pins and hold margin are set in ``syn/units/<unit>.mk``, which
``config.mk`` includes, and the SDC is the same for every unit.

The equalizer is laid out beside it in the same way, from the same
configuration and SDC, with its units read from ``rtl/nc_eq_top.f``:
``nc_eq_csr``, ``nc_eq_taps``, ``nc_eq_grad``, ``nc_eq_fir``,
``nc_eq_search``, ``nc_eq_freq`` and ``nc_eq_err``. The delay-line RAMs of
``nc_eq_grad`` and ``nc_eq_err`` are ``fakeregfile_64x64`` macros, as in
``nc_out``. The units of the two blocks are listed in ``NC_PNR_UNITS`` and
``EQ_PNR_UNITS`` of the Makefile.

The error unit ``nc_eq_err`` is 980,338 cells at 8 lanes and is laid out in
two levels. Its carrier search ``nc_eq_search``, one instance per
polarization, is most of it and is laid out first as a unit of its own. The
search routes on M5 and below, brings its power out as M5 pins and has every
port on the bottom edge, and the flow then writes an abstract LEF of the
routed search and a timing model of each corner. The error unit is
synthesized with the search kept as a black box timed by the WC model, and is
laid out with the two searches placed as macros side by side along the top of
its core (``syn/place_macros.tcl``, with its own power grid in
``syn/pdn_macros.tcl``). The rest of the unit, with its two frequency
estimates and the five register files of its delay line, is placed in the
rows below, where every port lies. The frequency estimate ``nc_eq_freq`` is
also laid out as a unit of its own. The clock tree of the error unit leaves
the searches' own insertion, which their models give, out of its balance
(``-no_insertion_delay`` in ``CTS_ARGS``), so its registers are clocked about
as early as those of a unit without macros, and the searches' registers
later. The hold delay that the border figure asks for is then placed on the
searches' inputs, where their models leave room for it, and not on the bank
inputs that also feed the square of the grid step. ``make equiv`` compares
each search at its pins as a cell of its timing model, as it does the
register files, and proves the search against its own RTL in a separate run.
A unit that places macros waits for the whole layout of each macro that the
same make call lays out, because that layout deletes the old abstract first
and writes the new one last, so ``make -j pnr`` keeps the order of a serial
run. Otherwise it lays out any abstract that is missing.

The CD compensator is 220,621 cells at 8 lanes after synthesis and is laid
out whole as ``nc_cd_top`` (``CD_PNR_UNITS`` of the Makefile), with its
sources read from ``rtl/nc_cd_top.f``. The layout holds every unit of the
block, both transforms of each polarization and the top's tag, flag and epoch
delay lines, so the frames, bins and banks between its units are timed as
paths within it rather than as borders. Its ports keep the shared border
figure of 70 ps, and its APB port and reset a fifth of the period.

Every border between two units of a block is timed from both sides by the
same two figures, which the SDC gives both units alike. The top is taken to
bring the clock edge to every unit's clock pin at the same time, so that the
times at every unit's ports count from one edge. A border signal may change
from the block's border figure on, 70 ps for Neath-CPR and 250 ps for the
equalizer (``NC_BORDER_CLOCK`` in ``config.mk``), and it has settled half a
period (1,041.5 ps) after the edge. The SDC times the ports against a virtual
clock with the border figure as its insertion. An input changes at that
figure at the earliest and at half the period at the latest. An output must
not change before that figure plus the hold uncertainty, and must have
settled by half the period less the setup uncertainty. The unit that drives a
border is thus held to the times that the unit behind it assumes, with the
clock uncertainty of each side to spare: 20 ps of hold and 80 ps of setup at
every border, for the wires between the units and the skew of the top's tree
between their clock pins. Two kinds of border settle at other times, with the
same figure on both sides. The equalizer's banks (``o_banks`` of the register
unit, ``i_banks`` of the units that read them) leave straight from registers
and have settled after three tenths of the period, because the error unit
feeds them through long logic into its registers and its searches. So do the
frames and bins that the compensator's units hand on (``o_x_frame``,
``o_y_frame``, ``o_data``, ``o_bins`` and the ``i_data`` and ``i_bins`` that
take them), because the first column of each transform takes its butterflies
straight from its inputs. The
frequency estimate and error power that a register unit reads back
(``o_freq``, ``o_epm``) and the errors that the gradient unit takes
(``o_err_*``) reach registers on the receiving side through at most a read
multiplexer, and may take four fifths of the period, because the error unit
forms them in registers that its tree clocks late. The APB ports
of the register units and the reset are the block's own, not borders, and
keep a fifth of the period on each side, because the error of a transfer is
decoded in its access cycle and the reset fans out to every register of a
unit.
``make synth`` reads the same SDC, with 150 ps as the border figure and as
the ideal latency of the core clock.

One border figure serves both corners. An output that can change before it
at BC takes hold buffers, and so does an input whose registers are clocked
well after it at WC. Neath-CPR's figure lies below the earliest outputs of
its fastest units, so its hold buffers go to the inputs of the units with
deeper trees, ``nc_window`` most of all. The equalizer's trees are deeper and
further apart, and its figure lies after the tree of its register unit so
that fewer hold buffers go into the inputs of the filter, gradient, tap and
error units. The register unit makes up the difference at its outputs with
eight buffers ahead of its tree (``syn/clock_delay.tcl``). On the clock they
carry the rising edge alone, while a hold buffer on an output is timed on its
faster edge at BC and its slower one at WC, so the chain costs less setup
slack at WC for the same hold at BC. The tree of every unit is built out to
about the border figure at WC where it would otherwise be faster
(``tools/README.rst``). Each unit's settings also give the ideal latency of
its core clock before the tree is built (``NC_CLOCK_INSERTION``). The flow's
hold repair stops at a fifth of the unit's instances in each pass. ``nc_metric_settings`` and the
equalizer's gradient, frequency and error units take a second pass after
clock tree synthesis with no such cap (``syn/hold_repair.tcl``), because
they need more hold buffers than that at their inputs.

The search's ports face only the error unit, whose layout times them through
the search's timing models, so ``nc_eq_search`` keeps a border figure of its
own, 410 ps, within its routed tree at BC. Hold is repaired last
after global routing, against the tree as its estimate gives it. The routed
tree of ``nc_eq_search`` comes out about 31 ps earlier at BC than that
estimate, and its decision outputs leave straight from registers, so its hold
is repaired with a 40 ps margin.

A unit passes when every net is routed, the router reports no DRC violation
during routing, the router's design rule check of the final layout (fill
included) finds nothing, and the worst setup and hold slack at the WC and BC
corners are not negative at 480 MHz. ``syn/finish_report.tcl`` writes into
the flow's metrics the slack of each corner, the count of unrouted nets, the
earliest and latest clock arrival at the registers at each corner, the hold
buffers on paths from input ports and to output ports, and the count of the
final check, whose items go to ``reports/.../6_final_drc.rpt``.
``syn/pnr_report.py`` prints one row per unit with the results, a second
table with the border figure, the tree and the hold buffers at the
ports, and the rule and layer of every item of the final check. A missing
report, section or figure, a line it cannot parse, or a count of items that
differs from the check's own, fails the target, as does a unit that misses.
A unit also misses on a router antenna violation, on a corner with no timed
path, on a net of two or more pins that the final parasitics leave out, on a
port without both a minimum and a maximum delay on both edges, on a timing
exception in its final constraints, and on a layout made under another copy
of ``syn/nc_top.sdc``.

``make pnr`` clears the folders of all its units first and carries on past a
unit whose flow fails, so that the report covers every unit and reads nothing
of an earlier run. It then runs ``make equiv`` on every routed netlist, and it
fails if any unit misses, any proof fails, or a unit of the three blocks'
lists is left out of ``PNR_UNITS``.

The final check finds nothing in the layouts that the README reports.
OpenROAD's own ``check_drc``, run on the same layouts as DEF, reports items
of the kinds below in seven units (503 in all). ``nc_window`` was not
checked that way, because the machine ran out of memory when the check
had reached 11 GB.

.. list-table::
   :header-rows: 1

   * - item
     - layers
     - items
     - cause
   * - corner spacing
     - M2, M3
     - 129
     - Two line ends on neighbouring tracks, 18 nm apart, staggered by less
       than 20 nm. OpenROAD reads the 20 nm corner rule as the larger of the
       two axis gaps. The platform's KLayout deck measures it (M2.S.6, M3.S.6)
       as a Euclidean distance and leaves out corners beside parallel runs,
       and flags none of them in ``nc_fot`` or in an earlier layout of
       ``nc_metric_cell``. They are not taken as violations.
   * - min width
     - M4
     - 3
     - A routing patch 20 nm wide that overlaps the end of a 24 nm wire, so
       the metal is 24 nm wide throughout. Not a violation.
   * - corner spacing
     - M4, M6
     - 6
     - Not explained. The KLayout deck has a tip-to-tip rule for line ends
       on neighbouring M4 tracks (M4.S.3) that the LEF does not give the
       router.
   * - end-of-line keep-out, end-of-line spacing, metal spacing
     - M1 to M4
     - 365
     - Not explained. Nearly all lie between shapes of one net, such as a
       line end and its own via pad. The KLayout deck flags none of the
       places of the four such items in ``nc_fot``.

The platform's KLayout deck is not part of ``make pnr``. On ``nc_fot`` it
took 29 minutes on one core and flagged items of its own: tip-to-tip and
parallel-run rules of M4 and M5 (M4.S.3, M4.S.5, M5.S.5, 82 in all), which
the LEF does not give the router, and spacing rules within the standard
cells. These have not been analysed.

``make equiv`` proves the routed netlist of every unit equal to its RTL at
8 lanes, with the register-file macros compared at their pins. Only a proof
passes: a difference, an undecided or refused run and a time-out fail.

``make gls`` synthesizes the whole 8-lane top, with the metric's lane and cell
kept as modules, and runs it with the kit's cell models in the plain
testbench ``dv/tests/gate/tb_gate.sv``, four-state and from X. The stimulus
and the expected values come from the model (``gate_stimulus.py`` and
``gate_check.py``). After reset every control output must be known in every
cycle, and every register is read back to back from the first cycle after
reset, each read known and equal to its reset value. A 16-QAM stream with
gaps on both polarizations and one immediate commit to pMAP with N = 15 must
then match the model bit for bit, with epochs 0 and 1 on both outputs.
``make gls-rtl`` runs the same testbench on the RTL.

``make gls`` then synthesizes the equalizer's 8-lane top, with the filter's
lane kept as a module, and runs it from X in its own testbench
``dv/tests/gate/tb_eq_gate.sv``. ``eq_gate_stimulus.py`` writes the inputs of
every cycle, and ``eq_gate_check.py`` runs the same inputs through the
bit-exact twin and compares every cycle after reset. The run passes when:

- ``o_valid``, ``o_pready`` and ``o_pslverr`` are known in every cycle after
  reset, ``o_pready`` is low only in the first of them, and ``o_pslverr`` is
  high only in an access phase that the twin answers with an error.
- Every mapped register, read back to back from the first cycle after reset,
  is known and equal to its reset value in ``doc/equalizer_interface.rst``.
- A 16-QAM stream with valid gaps, random samples in the gaps, is switched
  from CMA to DD by one commit under traffic, and every output beat is
  bit-exact to the twin in the cycle that the twin gives.
- A capture under traffic is read back as 120 tap components equal to the
  twin's, and the counters, status and frequency estimates read after the
  traffic equal the twin's.

``make gls-eq`` runs the equalizer alone, and ``make gls-eq-rtl`` runs its
testbench on the RTL.

Results
-------

The figures below come from one run of ``.ci/run`` on a clean clone with an
empty HOME, at 8 lanes, on eight cores.

.. list-table::
   :header-rows: 1

   * - target
     - result
     - time
   * - ``make coverage``
     - Neath-CPR: 12 runs merged, 100% of lines and 100% of branches over all
       files, two written exclusions, 80 of 80 cover points hit. Equalizer: 10
       runs merged, 100% of lines and 100% of branches over all files, two
       written exclusions, 62 of 62 cover points hit
     - 420 s
   * - ``make formal``
     - 14 of 14 tasks passed (7 proofs by k-induction, 7 cover tasks)
     - 341 s, beside coverage
   * - ``make mutants``
     - Neath-CPR: 30 mutants, 25 killed, 4 proved equivalent by eqy, 1 waived.
       Equalizer: 30 mutants, 29 killed, 1 proved equivalent by eqy
     - 279 s

Mutants m07 and m08 widen a slice beyond its field, m13 moves a clamp to a
value where both forms agree, and m24 only gates the RAM wrapper's
simulation checks, which synthesis drops. The m18 waiver is in
``waivers.csv``. Mutant e19 sticks a register that feeds only an assertion of
the slicer and is proved equivalent. The equalizer has no waiver, because
e26 now changes the rounded fourth power that the frequency estimator
registers and is killed.
