Neath-CPR specification
=======================

Neath-CPR is a feedforward carrier phase recovery engine for a dual-polarization
coherent receiver. It estimates the carrier phase of every symbol by blind phase
search (BPS) over 32 test phases in one quadrant, with either the Euclidean
distance or the polar MAP (pMAP) distance, removes a residual frequency offset
with a second-order tracking loop, and derotates, slices and differentially
decodes the symbols. The algorithm follows "Improved Linewidth Tolerant Carrier
Phase Recovery Based on Polar MAP Metric Estimate" (Sales, Faruk and Savory),
Sections 2 to 4. Ports and registers are in ``interface.rst``. The
equalizer is specified in ``equalizer_specification.rst``.

This document gives every number and rule that a bit-exact model of the block
needs. All arithmetic is on integers. ``>>`` is a shift towards minus infinity
on signed values, ``mod`` always returns a non-negative result, and a value
said to wrap is taken modulo two to the power of its width.

Structure
---------

Each polarization has its own datapath of ``LANES`` lanes (128, or 8 for the
layout build), and one register block serves both. The two polarizations never
exchange data, so everything below is described for one polarization.

.. code-block:: text

   input --> polar --> fot --> metric --> window --> unwrap --> out --> output
     |        CORDIC    NCO     32 cells    2N+1 sum   pi/2       derotate,
     |                  ^       per lane    argmin     unwrap     slice, decode
     |                  +------ beat advance ------------+          ^
     +------------------ symbol FIFO ---------------------------------+

A beat is the group of ``LANES`` symbols that one polarization presents in one
cycle with its input valid asserted. Lane 0 carries the earliest symbol. Beats
are numbered from 0 after reset, counting valid beats only, and the symbol index
of lane ``j`` of beat ``t`` is ``LANES*t + j``.

Number formats
--------------

=================  ======  =====================================================
quantity           bits    format
=================  ======  =====================================================
input I, Q         9       two's complement, -256 to 255
output I, Q        9       two's complement, saturated
magnitude          10      unsigned, CORDIC gain included (1.646760 times \|y\|)
angle              12      unsigned, 4096 counts to one turn
test phase index   5       test phase ``b`` is the angle ``32*b``
metric             12      unsigned, saturated at 4095
window sum         17      unsigned
weight ``w``       14      unsigned, 12 fractional bits, saturated at 16383
weight root       6       unsigned, see Metric
radial term       12      unsigned, saturated at 4095
NCO phase, freq    24      two's complement, 2^24 counts to one turn, wrap
beat error         18      two's complement, angle counts
decision           8       unused high bits zero
epoch              8       wraps
=================  ======  =====================================================

Ring radii and ring thresholds are programmed in magnitude units, that is with
the CORDIC gain included. The slicer level spacing is in input units.

Constellations
--------------

Points lie on the odd-integer grid scaled by ``d``: QPSK uses coordinates
``+-1``, 16-QAM ``+-1, +-3``, 64-QAM up to ``+-7`` and 256-QAM up to ``+-15``.
A ring is a set of points of equal radius. Rings are numbered inside each
format from the innermost, and every ring of a smaller format is a ring of
256-QAM with the same points. The 32 rings of 256-QAM are the geometries ``g``
below. A ring is symmetric about 45 degrees, so only its points in the first
quadrant are listed, as angles in counts (``round(atan2(b, a) * 4096 / 2pi)``).

===  ======  =====================  ===  ======  =====================
g    r^2     point angles           g    r^2     point angles
===  ======  =====================  ===  ======  =====================
0    2       512                    16   170     50, 369, 655, 974
1    10      210, 814               17   178     148, 876
2    18      512                    18   194     239, 785
3    26      129, 895               19   202     447, 577
4    34      352, 672               20   218     322, 702
5    50      93, 512, 931           21   226     43, 981
6    58      264, 760               22   234     129, 895
7    74      404, 620               23   242     512
8    82      72, 952                24   250     210, 395, 629, 814
9    90      210, 814               25   274     285, 739
10   98      512                    26   290     458, 566
11   106     331, 693               27   306     352, 672
12   122     59, 965                28   338     512
13   130     174, 431, 593, 850     29   346     412, 612
14   146     278, 746               30   394     466, 558
15   162     512                    31   450     512
===  ======  =====================  ===  ======  =====================

=========  =====  ================  ===============================
format     code   rings ``R``       ring ``r`` to geometry ``g``
=========  =====  ================  ===============================
QPSK       0      1                 0
16-QAM     1      3                 0, 1, 2
64-QAM     2      9                 0, 1, 2, 3, 4, 5, 6, 7, 10
256-QAM    3      32                ``g = r``
=========  =====  ================  ===============================

Polar conversion
----------------

Each lane converts its input ``(I, Q)`` to a magnitude and an angle by a
CORDIC in vectoring mode. The symbol is first folded into the first quadrant
by a quarter-turn count ``q``:

==========================  ===  ==============
condition                   q    ``(x0, y0)``
==========================  ===  ==============
I = 0 and Q = 0             0    (0, 0)
I > 0 and Q >= 0            0    (I, Q)
I <= 0 and Q > 0            1    (Q, -I)
I < 0 and Q <= 0            2    (-I, -Q)
I >= 0 and Q < 0            3    (-Q, I)
==========================  ===  ==============

With ``x = 4*x0``, ``y = 4*y0`` and ``z = 0``, twelve micro-rotations
``i = 0 .. 11`` follow. If ``y >= 0`` then ``x' = x + (y >> i)``,
``y' = y - (x >> i)`` and ``z' = z + A[i]``, otherwise ``x' = x - (y >> i)``,
``y' = y + (x >> i)`` and ``z' = z - A[i]``, all from the values before the
step. ``A = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5``
(``atan(2^-i)`` in 65536 counts to a turn). ``x`` and ``y`` need 14 signed
bits and ``z`` 18. The results are

* magnitude ``= min((x + 2) >> 2, 1023)``,
* angle ``= (1024*q + ((z + 8) >> 4)) mod 4096``,

except that the zero symbol gives magnitude 0 and angle 0. The saturated
corner (-256, -256) gives magnitude 597.

Frequency tracker
-----------------

The tracker holds an NCO phase ``PH``, a frequency ``F`` and an integrator
``I``, each 24 bits with 2^24 counts to a turn, all zero after reset. Beat ``t``
uses ``PH[t]`` and ``F[t]``. The NCO angle of lane ``j`` is

``n[t, j] = ((PH[t] + j*F[t] + 2048) mod 2^24) >> 12``

and the tracker passes on the derotated angle ``(angle - n[t, j]) mod 4096``.
After the beat, ``PH[t+1] = PH[t] + LANES*F[t]`` (wrapping).

``F[t]`` and ``I[t]`` are formed just before beat ``t`` enters, from the values
of the previous beat (zero before beat 0), under the bank of beat ``t``:

* if ``fot_clear`` is set, ``I[t] = 0`` and ``F[t] = 0``;
* otherwise, if ``fot_en`` is clear, ``fot_hold`` is set, or the beat is one of
  the first ``D_LOOP + 1`` beats after reset (``t`` counts from reset and does
  not wrap for this purpose), both keep their values;
* otherwise, with ``E = e[t - D_LOOP] * 2^(12 - log2(LANES))``,
  ``kp = 5 + fot_kp`` and ``ki = kp + 7 + fot_ki``,
  ``I[t] = I[t-1] + rs(E, ki)`` and ``F[t] = F[t-1] + rs(E, kp) + I[t]``,
  wrapping at 24 bits. ``rs(E, k) = sign(E) * ((|E| + 2^(k-1)) >> k)`` rounds
  to nearest with halves away from zero. A plain shift would round towards minus
  infinity, and the integrator would then drift by half a count per beat on a
  zero-mean error and settle at a false frequency.

``e[s]`` is the beat error of beat ``s`` from the unwrapper, defined for
``s >= 1``. The update of beat ``t`` depends only on beat indices, so the
output never depends on where the valid gaps fall. ``D_LOOP`` is 30 at 128
lanes and 31 at 8 lanes (``LAT_FOT + LAT_METRIC + LAT_WINDOW + LAT_UNWRAP + 3``
cycles, one beat per cycle at full rate).

The gain fields are offsets, so every setting the register admits is stable at
this loop delay: ``kp`` runs from 5 to 12 and ``ki`` from ``kp + 7`` to
``kp + 14``. At ``D_LOOP`` of 30 and 31 every admitted setting is stable, and
the least damped one (``kp`` 5, ``ki`` 12) has its largest pole at about 0.992.
At 61.44 GBd an offset of 200 MHz is 0.003255 turns per symbol, or 54,613
counts of ``F``.

Metric
------

Each lane computes one metric per test phase ``b`` (0 to 31) from its
magnitude ``m`` and derotated angle ``theta``, under the bank of its beat. The
angular term ``w*dtheta^2`` is formed as the square of ``sqrt(w)*dtheta``, with
the root taken once per lane and candidate ring, so that each of the 32 cells
multiplies a short root by a short distance and squares the result.

Ring select
   ``r`` is the number of thresholds ``thr[i]``, for ``i`` from 0 to ``R - 2``,
   with ``thr[i] <= m``. Thresholds ``R - 1`` and above are ignored, so stale
   values left from a larger format have no effect.

Candidates
   The candidate rings are ``c = r - CAND_SPAN .. r + CAND_SPAN`` that lie in
   ``0 .. R - 1`` (``CAND_SPAN`` is 2, five candidates). The outer rings of
   64- and 256-QAM lie closer together than the radial noise at the target
   error rates, so the ring chosen by magnitude alone is often wrong, and the
   neighbours up to two rings away must be tried. Each candidate has
   the programmed radius ``X = radius[c]`` and the geometry ``g`` of ring ``c``
   in the table above.

Weight (per candidate, shared by the 32 test phases)
   ``p = X*m``. In Euclidean mode ``w = min((632*p + 32768) >> 16, 16383)``,
   which is ``p*(2pi/4096)^2`` with 12 fractional bits.
   In pMAP mode ``w`` is piecewise linear in ``p``: the segment ``s`` is the
   number of breakpoints ``pwl_bp[1..7]`` with ``pwl_bp[i] <= p``, and
   ``w = clamp(pwl_icpt[s] + ((pwl_slope[s]*(p - pwl_bp[s])) >> 20), 0, 16383)``
   with ``pwl_slope`` signed. Software fits the segments to
   ``p/(k*p + 1)^2 * (2pi/4096)^2 * 4096`` (Eq. 7 of the reference paper).
   The reset coefficients are the fit for ``k = 0``. They give a weight up to
   6 counts below the Euclidean one, so the two modes are close but not
   bit-identical at reset.

Radial term and root (per candidate)
   With ``sh_m = metric_shift``:

   * ``rad = min((m - X)^2 >> sh_m, 4095)``,
   * ``v = w << (sh_m mod 2)`` and ``h = (sh_m + 1) >> 1``,
   * ``e = 0`` if ``v < 2^ROOT_IDX_W``, otherwise
     ``e = ceil((bitlen(v) - ROOT_IDX_W) / 2)``, where ``bitlen(v)`` is the
     number of bits of ``v`` without leading zeros,
   * ``root = ROOT[v >> (2*e)]``, from the constant table
     ``ROOT[i] = floor(2^ROOT_FRAC * sqrt(i) + 1/2)`` for ``i`` from 0 to
     ``2^ROOT_IDX_W - 1``,
   * ``sa = ROOT_FRAC + 6 + h - e - A_FRAC - DT_DROP``.

   ``root * 2^(e - ROOT_FRAC)`` approximates ``sqrt(v)``, and
   ``sqrt(v) * dtheta / 2^(6 + h)`` is ``sqrt(w * dtheta^2 / 2^(12 + sh_m))``,
   the angular term before the shift, in metric units.

Per cell (test phase ``b``)
   ``phi = (theta - 32*b) mod 1024`` and ``dtheta`` is the smallest
   ``|phi - P|`` over the point angles ``P`` of geometry ``g``, a plain
   difference without wrap-around that lies in 0 to 512. Every ring is
   symmetric about 512, so this equals the distance on the circle, and
   ``phi`` can be folded to ``min(phi, 1024 - phi)`` first, after which only the
   points at or below 512 need to be tried.
   The candidate's metric is

   * ``a = min((root * (dtheta >> DT_DROP)) >> sa, A_MAX)``, with
     ``A_MAX = 2^(6 + A_FRAC)``,
   * ``min(rad + ((a * a) >> (2*A_FRAC)), 4095)``,

   and the cell's metric is the smallest over its valid candidates. ``a`` at
   ``A_MAX`` always gives 4095, the saturated metric.

================  =======  ================================================
constant          value    meaning
================  =======  ================================================
``ROOT_IDX_W``    6        bits of the root table index
``ROOT_FRAC``     3        fractional bits of the table, ``ROOT`` is 6 bits
``A_FRAC``        0        fractional bits of ``a``, which is 7 bits
``DT_DROP``       1        low bits of ``dtheta`` dropped before the product
================  =======  ================================================

With these values ``e`` runs from 0 to 5, ``h`` from 0 to 4 and ``sa`` from 4
to 12, and ``root * (dtheta >> DT_DROP)`` needs 14 bits.

Window and phase decision
-------------------------

For every symbol ``k`` and test phase ``b`` the window sum is the sum of the
metrics of the symbols ``k - N .. k + N`` that exist and belong to the same
epoch as symbol ``k``, where ``N`` is ``win_n`` of that epoch (0 to 15).
Symbols are adjacent in stream order, across lanes and across beats, whatever
the valid gap between two beats. The first beat after reset and the first
beat of every epoch start a new window segment, so a window is truncated at a
commit and at reset on both sides. The phase decision ``b[k]`` is the test
phase with the smallest sum, and ties go to the lowest index.

A beat can only leave the window once the ``K = ceil(15/LANES)`` valid beats
after it have arrived (``K`` is 1 at 128 lanes and 2 at 8 lanes). When the input
stops, the last ``K`` beats stay in the block until more valid beats arrive or
the block is reset. They are never flushed.

Unwrap
------

The unwrapper turns the phase decisions, which are ambiguous by a quarter turn,
into a continuous estimate. For each symbol the raw step is
``s = b[k] - b[k-1]``, where ``b[k-1]`` is the previous symbol in stream order
(lane ``LANES - 1`` of the previous valid beat for lane 0). The step is wrapped
into ``-16 .. 15``: the quarter-turn increment is ``-1`` if ``s >= 16``,
``+1`` if ``s < -16`` and 0 otherwise, and the wrapped step is
``ws = s + 32*increment``. Lane 0 of the first beat after reset has
``s = 0``.

The quarter-turn count ``Q[k]`` is the sum of all increments since reset (only
its value modulo 4 matters) and the unwrapped angle is
``u[k] = (1024*Q[k] + 32*b[k]) mod 4096``. Continuity carries across valid gaps
and across commits.

The beat error of beat ``t >= 1`` is ``e[t] = 32 * sum(ws)`` over the
``LANES`` symbols of the beat, the advance of the unwrapped angle across the
beat. Beat 0 after reset has no error.

A slip event is a symbol with ``|ws| >= slip_thr`` (bank of its beat). The
slip counter of the polarization adds the number of events of every beat.

Derotation, slicing and decoding
--------------------------------

The total phase of a symbol is ``phi = (n[t, j] + u) mod 4096``, with ``n`` the
same NCO angle that the tracker subtracted, and is output as the phase
estimate. The original input symbol is rotated by ``-phi``:

* ``C = round(2048*cos(2pi*phi/4096))`` and ``S = round(2048*sin(2pi*phi/4096))``,
  13-bit signed, from a constant table,
* ``Ir = I*C + Q*S`` and ``Qr = Q*C - I*S``,
* the output is ``sat((Ir + 1024) >> 11)`` and ``sat((Qr + 1024) >> 11)``,
  saturated to -256 .. 255.

The slicer works on the saturated output ``(oi, oq)``. Its quadrant ``q`` is 0
for ``oi >= 0, oq >= 0``, 1 for ``oi < 0, oq >= 0``, 2 for ``oi < 0, oq < 0``
and 3 for ``oi >= 0, oq < 0``. The symbol is rotated into the first quadrant,
``(a, c) = (oi, oq), (oq, -oi), (-oi, -oq), (-oq, oi)`` for ``q = 0 .. 3``.
With ``L`` levels per half axis (1, 2, 4 and 8 for QPSK to 256-QAM) and the
programmed level spacing ``D`` (the distance between neighbouring levels, twice
``d``), the level indices are ``ka = #{k in 1 .. L-1 : a >= k*D}`` and
``kc = #{k in 1 .. L-1 : c >= k*D}``.

The quadrant is decoded against the previous symbol in stream order,
``dq = (q - q_prev) mod 4``, with ``q_prev = 0`` before the first symbol after
reset. With ``m = log2(L)`` and ``gray(v) = v xor (v >> 1)``, the decision is

=================  ==================
bits               content
=================  ==================
1:0                ``gray(dq)``
2+m-1 : 2          ``gray(ka)``
2+2m-1 : 2+m       ``gray(kc)``
7 : 2+2m           zero
=================  ==================

The transmitter that matches this decoder maps bits 1:0 to ``dq`` through the
inverse Gray code and adds it to its previous quadrant (0 at the start), takes
``ka`` and ``kc`` from the other bits, and sends the point
``((2*ka + 1)*d, (2*kc + 1)*d)`` rotated by ``q`` quarter turns.
A quarter-turn slip of the estimate therefore corrupts at most two decisions.

Nominal scale and reset bank
----------------------------

Reset loads 16-QAM with ``d = 48`` input units. The reset bank is

==================  =====================================================
field               reset value
==================  =====================================================
format, metric      16-QAM, Euclidean
N                   5
metric_shift        4
slip_thr            8
level spacing D     96
tracker             enabled, not held, not cleared, ``fot_kp`` 1, ``fot_ki`` 1
thr[0], thr[1]      181, 293 (the others 1023)
radius[0..2]        112, 250, 335 (the others 0)
pwl_bp[s]           ``s * 2^17``
pwl_slope[s]        10107
pwl_icpt[s]         ``(10107*s + 4) >> 3``
==================  =====================================================

For another format with half-spacing ``d``, the radius of ring ``c`` is
``round(1.646760 * d * sqrt(r^2))`` and each threshold is the rounded-up
midpoint of two neighbouring radii. The metric shift that keeps the metric's
scale is ``round(2*log2(d/12))``, so 16-QAM at ``d = 48`` takes 4, 64-QAM at
``d = 24`` takes 2 and 256-QAM at ``d = 12`` takes 0.

Epochs and commits
------------------

Every beat carries a tag: valid, bank select, epoch and a first-beat flag. The
register block tags each beat as it enters, and every unit reads its settings
from the bank that the tag names, so a beat is measured, windowed, unwrapped
and sliced under exactly one epoch. The first valid beat after reset and the
first beat of every new epoch carry the first-beat flag.

A commit copies the staging registers into the idle bank and fixes the next
epoch. A commit with a target names the beat index ``S`` at which both
polarizations switch, and is accepted only if ``S`` is at least
``COMMIT_LEAD`` (4) beats ahead of both beat counts, read as a signed 32-bit
distance. The immediate form loads the bank at once and, ``COMMIT_LEAD``
cycles later, takes ``S`` as the larger of the two beat counts, so an idle
input switches on its next valid beat. Each polarization switches on its own
beat ``S``. The old bank becomes idle again only when no beat of the old epoch
remains in either polarization, counted per bank as beats enter and leave.

Latency and flow
----------------

There is no stall and no output backpressure. The output data ports carry no
meaning in a cycle without output valid. At 100% valid every beat leaves
exactly ``LATENCY`` cycles after it enters, 44 cycles at 128 lanes and 45 at
8 lanes, for every format, metric and ``N``. Each valid input beat gives
exactly one output beat, in order. With gaps a beat leaves when the ``K``-th
valid beat after it has entered plus a fixed delay, so its latency grows by
the gap.

Pipeline
--------

Every stage advances in every cycle and carries the beat tag. Only the window
input registers and the state carried from beat to beat are enabled by the
input valid. The stages of each unit, in cycles from its input register to its
output register, are

==================  ==========  =============================================
unit                cycles      content
==================  ==========  =============================================
input register      1           symbols and tag
polar               7           fold, 12 micro-rotations, rounding
tracker             2           NCO angle, subtraction
metric              12          see below
window              ``K`` + 8   held beats, sums, argmin
unwrap              4           prefix sum, carry, beat error
out                 8           derotation, slicing, decoding
output register     1           outputs
==================  ==========  =============================================

The metric's stages are

=====  ====================================================================
stage  content
=====  ====================================================================
1      threshold compares and ring count, both banks
2      ring of the beat's bank, candidates, radii and geometries
3      ``p = X*m`` and ``m - X``
4      radial term, weight segment
5      segment product
6      weight, clamped
7      root table index ``v >> (2*e)`` and ``sa``, and in each cell
       the folded ``phi``
8      root from the table, and in each cell ``dtheta``
9      ``a`` in each cell
10     candidate metrics in each cell
11     first two levels of the smallest of five
12     smallest and output register
=====  ====================================================================

The metric's settings reach its lanes through a registered tree: the bank
registers, one copy of each bank's settings and of the values derived from
them (the weight offsets ``pwl_icpt*2^20 - pwl_slope*pwl_bp``), one copy per
group of 16 lanes, and in each group the copy selected by the bank of the beat
one stage ahead of its use, with the beat's bank bit copied per group. A
setting read in more than one stage (``metric_shift`` in stages 4 and 7) has a
selected copy for each, or is carried down the lane with the beat. A net that
enters a lane therefore drives at most 16 lanes, and a net that enters a cell
comes from its own lane, at every lane count.

The tree's depth is bounded by the first beat after reset, not by the commit
lead. Reset loads the bank registers in the cycle ``r`` in which ``i_rst_n`` is
sampled low, and the first beat after reset can reach the metric's first stage
in cycle ``r + LAT_IN + LAT_POLAR + LAT_FOT + 1``. A setting therefore passes
at most ``LAT_IN + LAT_POLAR + LAT_FOT`` (10) registers after the bank
register before a stage-1 reader, and one more for each later stage, so the
tree needs no reset of its own. A commit leaves more time, because its first
beat enters at least ``COMMIT_LEAD`` cycles after the bank is loaded.

Reset
-----

``i_rst_n`` is synchronous and active low. From the first rising edge at which
``i_rst_n`` is sampled low, the input is ignored, the output valids are low
and the APB port is not ready. Because these outputs are registered, the cycle
in which ``i_rst_n`` first goes low still shows their previous values, and an
APB access completed in that cycle returns the ``o_pslverr`` and read data of a
normal access, and its write has no effect. Reset clears the
pipeline, the window history, the unwrap state, the previous quadrant, the
tracker, the FIFO pointers, the beat counts and all counters, and loads the
reset bank into the staging registers and both banks. The first APB access and
the first input beat after reset ends are taken normally.
